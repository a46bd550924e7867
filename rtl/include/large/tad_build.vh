// Large build
// Each module includes all of these and uses a subset
/* verilator lint_off UNUSEDPARAM */
localparam TAD_CHANNELS  = 32;
localparam TAD_SPM_BYTES = 524288;
/* verilator lint_on UNUSEDPARAM */
