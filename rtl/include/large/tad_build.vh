// Large build
localparam TAD_CHANNELS  = 32;
localparam TAD_SPM_BYTES = 524288;
