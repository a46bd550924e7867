// Reduced build of four channels
// Each module includes all of these and uses a subset
// The output buffer banks and the PPU row packing need at least 16 channels,
// so this build fails lint and elaboration.
/* verilator lint_off UNUSEDPARAM */
localparam TAD_CHANNELS  = 4;
localparam TAD_SPM_BYTES = 65536;
/* verilator lint_on UNUSEDPARAM */
