# Control properties, small build. Each harness states its environment.
[tasks]
sem_bounds
sem_abort_return
sem_job_cover
abort_bound
end_hold
axi_stable
axi_outstanding
burst_fatal
spm_scrub_grant

[options]
sem_bounds: mode prove
sem_bounds: depth 4
sem_abort_return: mode prove
sem_abort_return: depth 4
sem_job_cover: mode cover
sem_job_cover: depth 60
abort_bound: mode prove
abort_bound: depth 6
end_hold: mode prove
axi_stable: mode prove
axi_outstanding: mode prove
axi_outstanding: depth 4
burst_fatal: mode prove
burst_fatal: depth 4
spm_scrub_grant: mode prove
spm_scrub_grant: depth 2

[engines]
sem_bounds: smtbmc yices
sem_abort_return: smtbmc yices
sem_job_cover: smtbmc yices
abort_bound: smtbmc yices
end_hold: abc pdr
axi_stable: abc pdr
axi_outstanding: smtbmc yices
burst_fatal: smtbmc bitwuzla
spm_scrub_grant: smtbmc yices

[script]
sem_bounds: read_slang -I . -D FV_BOUNDS tad_sem_fv.sv tad_cmd.v tad_cmd_check.v tad_cmd_fetch.v tad_cmd_load.v tad_cmd_seq.v tad_cmd_store.v tad_cmd_walk.v tad_cmd_sem.v tad_safe_cmd_flags.v tad_safe_chk_hold.v tad_res_gen.v --top tad_sem_fv
sem_abort_return: read_slang -I . -D FV_ABORT_RETURN tad_sem_fv.sv tad_cmd.v tad_cmd_check.v tad_cmd_fetch.v tad_cmd_load.v tad_cmd_seq.v tad_cmd_store.v tad_cmd_walk.v tad_cmd_sem.v tad_safe_cmd_flags.v tad_safe_chk_hold.v tad_res_gen.v --top tad_sem_fv
sem_job_cover: read_slang -I . -D FV_JOB_COVER tad_sem_fv.sv tad_cmd.v tad_cmd_check.v tad_cmd_fetch.v tad_cmd_load.v tad_cmd_seq.v tad_cmd_store.v tad_cmd_walk.v tad_cmd_sem.v tad_safe_cmd_flags.v tad_safe_chk_hold.v tad_res_gen.v --top tad_sem_fv
abort_bound: read_slang -I . -D FV_ABORT tad_job_fv.sv tad_cmd_fetch.v tad_safe_cmd_flags.v tad_safe_alarm.v --top tad_job_fv
end_hold: read_slang -I . -D FV_HOLD tad_job_fv.sv tad_cmd_fetch.v tad_safe_cmd_flags.v tad_safe_alarm.v --top tad_job_fv
axi_stable: read_slang -I . -D FV_STABLE tad_axi_fv.sv tad_dma.v tad_dma_ctrl.v tad_dma_data.v tad_dma_agen.v tad_dma_wfifo.v tad_dma_res_chk.v tad_dma_res_beat.v tad_fifo.v tad_res_gen.v tad_ram_1r1w.v fakeregfile_128x64.v --top tad_axi_fv
axi_outstanding: read_slang -I . -D FV_OUTSTANDING tad_axi_fv.sv tad_dma.v tad_dma_ctrl.v tad_dma_data.v tad_dma_agen.v tad_dma_wfifo.v tad_dma_res_chk.v tad_dma_res_beat.v tad_fifo.v tad_res_gen.v tad_ram_1r1w.v fakeregfile_128x64.v --top tad_axi_fv
burst_fatal: read_slang -I . tad_burst_fv.sv tad_safe_burst.v tad_fifo.v --top tad_burst_fv
spm_scrub_grant: read_slang -I . tad_scrub_fv.sv tad_spm_scrub.v tad_spm_arb.v tad_secded72_dec.v --top tad_scrub_fv
hierarchy
# Free inputs of a harness are left undriven. They must become free signals
# before prep, which would otherwise fold them to constants.
setundef -undriven -anyseq
prep
async2sync

[files]
tad_sem_fv.sv
tad_job_fv.sv
tad_axi_fv.sv
tad_burst_fv.sv
tad_scrub_fv.sv
../../rtl/tad_cmd.v
../../rtl/tad_cmd_check.v
../../rtl/tad_cmd_fetch.v
../../rtl/tad_cmd_load.v
../../rtl/tad_cmd_seq.v
../../rtl/tad_cmd_store.v
../../rtl/tad_cmd_walk.v
../../rtl/tad_cmd_sem.v
../../rtl/tad_safe_alarm.v
../../rtl/tad_safe_cmd_flags.v
../../rtl/tad_safe_chk_hold.v
../../rtl/tad_safe_burst.v
../../rtl/tad_dma.v
../../rtl/tad_dma_ctrl.v
../../rtl/tad_dma_data.v
../../rtl/tad_dma_agen.v
../../rtl/tad_dma_wfifo.v
../../rtl/tad_dma_res_chk.v
../../rtl/tad_dma_res_beat.v
../../rtl/tad_fifo.v
../../rtl/tad_res_gen.v
../../rtl/tad_ram_1r1w.v
../../rtl/tad_spm_scrub.v
../../rtl/tad_spm_arb.v
../../rtl/tad_secded72_dec.v
../../rtl/macros/fakeregfile_128x64.v
../../rtl/include/tad_defs.vh
../../rtl/include/tad_desc.vh
../../rtl/include/tad_csr.vh
../../rtl/include/tad_selftest.vh
../../rtl/include/tad_secded72.vh
../../rtl/include/small/tad_build.vh
