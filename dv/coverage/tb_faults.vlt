`verilator_config
// The fault hooks force and release registers that the RTL assigns with <=,
// and the release counts as a blocking write here. Force and release act as
// in the simulator (dv/coverage/README.rst), so the message is waived.
lint_off -rule BLKANDNBLK -file "*" -match "*Blocking and non-blocking assignments to potentially overlapping bits*"
