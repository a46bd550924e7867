// Small build
// Each module includes all of these and uses a subset
/* verilator lint_off UNUSEDPARAM */
localparam TAD_CHANNELS  = 16;
localparam TAD_SPM_BYTES = 131072;
/* verilator lint_on UNUSEDPARAM */
