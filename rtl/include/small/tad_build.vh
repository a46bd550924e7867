// Small build
localparam TAD_CHANNELS  = 16;
localparam TAD_SPM_BYTES = 131072;
