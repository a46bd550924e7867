# Changelog

## 1.1.0 (not yet released)

- The float stage aligns in a window of 97 bits (E+4 down to E-92), and
  when exactly one term is cut and the others add up to zero it takes that
  term alone (the isolated term rule), so every normal stage result is
  within one ulp of the exactly rounded sum. The stage latency is
  unchanged. `mac_fp_cancel` passes and is no longer a known failure.
- Background scrubbing of the scratchpad. A scrub engine in `tad_spm`
  (`tad_spm_scrub`) reads one 32-byte row at a time as the lowest-priority
  requester of its bank pair, granted only in cycles in which no port asks
  for that pair, decodes the row on its own return path and writes every
  correctable word back from registers of its own under the cancel rule.
  Uncorrectable words are reported once each through a table of 8 reported
  words, with `alarm_ue`, an interrupt cause and a log of the first address,
  and no job is aborted. The word of the last injection is left alone until
  a port reads or writes it. New registers SCRUB_CTRL (reset value
  disabled), SCRUB_ROW, SCRUB_SWEEPS and SCRUB_UE, counters SCRUB_READS,
  SCRUB_CE and SCRUB_UE, IRQ_STATUS.SCRUB_UE, ALARM.SCRUB_UE and
  BUILD.SCRUB. An idle sweep takes exactly rows x max(INTERVAL, 4) cycles
  (interface specification, Background scrubbing).
- The lockstep copies, their comparators, the burst tracker and the alarm
  aggregation now sit in `tad_safe`, and the residue alarm collector and the
  start-up self-test in a new unit `tad_res`. `tad_top` holds only the unit
  instances, the reset synchronizer wrapper and wiring.
- The B hold timer frees a weight half in the cycle in which its last row
  leaves the array, so the minimum full-rate pass length is
  `TAD_ARRAY_OUT + TAD_CHANNELS + 6` rows (105 large, 89 small), plus one
  per lost weight read grant.
- An INJ_CTRL write in the cycle in which an injection is taken, or in the
  cycle after it, now wins for both targets, and a re-armed scratchpad
  injection is taken by the next write to its word. `ecc_inj_write_race`
  passes and is no longer a known failure.
- A scratchpad read writes back every word it corrects, all those of an A or
  B row or a DMA beat and those of other ports' reads in the same cycle,
  where only the first corrected word of a cycle was written back. The
  corrected write-back queue holds twelve rows with a word mask each, kept
  twice (`ecc_ce_two_words`). While it could not take the corrections of
  every read in flight, the DMA, A and B reads are held until it is empty,
  so no correction is dropped (`ecc_ce_dense_rows`, `ecc_ce_rerun_clean`).
  A job that reads no bad word is never held.
- An AXI error response fails the running job from the cycle after its
  handshake, where it used to count only once its side had drained. An abort
  is then pending, so the watchdog covers a drain whose responses never come,
  a later CTRL.ABORT leaves the job with the bus error, and the error's
  address and response are kept. A later DECERR of the same transfer still
  raises the cause to DECERR, and ERR_DETAIL then holds 3.
- A job that is open when ENABLE rises ends without moving the head from
  zero, so a restarted ring runs nothing stale, and every job end reports
  the job's own ring index in LAST_JOB. A job that ends with DESC_RD reports
  tag 0, whichever descriptor beat failed.
- In the fatal state the DMA abort is held, so the DMA keeps no read beat
  and drops its queued write beats and burst lengths while the burst
  tracker completes the bus. A self-test run before, during or after that
  drain passes and leaves ALARM and the counters as they were.
- A self-test started by CTRL.SELFTEST first waits 80 cycles, with its
  checkers not yet inverted, for rows that a job ended at once by the fatal
  state left in the array, the accumulator and the element lanes. A
  self-test written right after a lockstep-driven fatal entry now gives the
  result and timing of one written long after, and every requested
  self-test takes 80 cycles longer (1,133 cycles large, 1,071 small).
- In the fatal state the DMA drops a write beat in its W output register
  that the burst tracker never let onto the bus, so STATUS.IDLE rises once
  the bus has drained.
- Each scratchpad port takes its grant from an arbiter copy of its own,
  fed by the requests that share its bank pair, instead of from an OR over
  the pair arbiters. Grants are the same in every cycle, and the large
  `tad_spm` now meets setup at WC in layout.
- The float stage's round step counts the sign bits of the window sum with
  a tree and rounds the shifted sum without negating it first, and the
  window add carries across 8-bit groups whose terms s4 registers, so the
  wider window meets 400 MHz in synthesis. Outputs and latency are unchanged.
- The interface specification defines which bursts form one transfer for
  the DECERR rule, what ERR_DETAIL holds, when an aborted or failed job
  ends after its last response, how late that response may come before the
  watchdog makes the engine fatal, and the cycles from `alarm_ue` to the
  job's end report. `abort_end_cycles`, `axi_err_transfer_read` and
  `axi_err_transfer_write` check these figures.
- Float tests: `gemm_bf16_cancel`, `gemm_e5m2_cancel` and `gemm_fp16_cancel`
  (exact cancellation in a stage beside a cut term), cancellation rows for
  every format in `tb_mac`, and a check of the stage model against the
  exactly rounded sum over structured and random rows (`make test-sw`).
- A tile that lies wholly in the bottom padding loads input row 0, as a tile
  in the top padding does, instead of a row past the tensor.
- Tests: the scrub's functional tests (`scrub_sweep_time`,
  `scrub_ctrl_changes`, `scrub_through_jobs`), its error tests
  (`scrub_ce_resident`, `scrub_misdirect`, `scrub_ue_once`,
  `scrub_ue_table_full`), a unit testbench of the scratchpad with the scrub
  (`dv/scrub`), `+scrub` reruns of every injection test, both utilization
  tests and both self-test tests with the scrub at INTERVAL 1, and the upset
  reproducers `upset_conv_scrub_wb_mask` and `upset_dw_elem_kind` (known).
  A control proof that the scrub is never granted a pair that another
  requester asks for (`spm_scrub_grant`). Twelve mutant rows drawn from the
  new and changed lines.
- Tests of these mends, each failing on the earlier RTL:
  `axi_err_read_then_abort`, `axi_err_write_then_abort`,
  `axi_err_read_held`, `axi_err_write_held`, `ring_enable_restart`,
  `desc_read_error_tag`, `selftest_fatal_read`, `selftest_fatal_write`,
  `selftest_fatal_held_read`, `selftest_fatal_held_write`,
  `selftest_fatal_lockstep`, `fatal_w_stage_idle`, `conv_pad_only_tile`,
  `conv_pad_no_foreign_read`, `conv_pad_outer_tiles`,
  `dwconv_pad_no_foreign_read`, `ecc_ce_two_words`, `ecc_ce_row_writeback`
  `ecc_ce_two_ports`, `ecc_ce_dense_rows` and `ecc_ce_rerun_clean`, with new cases in the scratchpad and scrub unit
  testbenches. `desc_checks_zero_size` checks RANGE and SHAPE of resident
  regions with a zero size, which the reference model now counts as one.
  The memory model can hold a channel, fail a single read beat and refuse
  reads outside given windows.
- Unit layouts time the synchronized reset. A unit's `rst_n` port has the
  port budgets, so recovery and removal are checked at WC and BC, and only
  the clears of the reset synchronizers are cut. Outputs are held for the
  50 ps that inputs count on (output minimum delay -50 ps). The layout and
  synthesis reports fail on any negative slack, failing endpoint, router
  violation or unrouted net, and on a safety share of 15% or more, unless
  `syn/allowances.txt` lists the miss with its figures.
- The interface specification gives the shortest drain of a failed job (77
  cycles from the failing response, 76 from BVALID of a CTRL.ABORT write,
  one more when a row issues as the abort stops the issue) and says that a
  self-test leaves the self-test length as it found it (`abort_end_cycles`,
  `selftest_repeat_length`).
- Measured on this release's RTL: `.ci/run` passes (lint, elaboration,
  every unit test, 390 top-level runs passed and 1 known, 123 mutant rows
  with 102 killed, 17 proved, 2 waived and 2 known, 8 control proofs); GEMM
  91.0% (`gemm_resident_util`) and convolution 76.7% (`conv_util`) with and
  without the scrub (`make test`); in synthesis the large build meets 400
  MHz by +88.7 ps and the small build misses by 4.9 ps only on the allowed
  element-lane path, with a safety share of 11.15% small and 9.53% large
  (`make synth-small`, `make synth-large`); every unit of both
  builds laid out under the present constraints, meeting setup, hold,
  recovery and removal at both corners with no router violation and proved
  equal to its RTL (`make pnr-<build>-<unit>`, `make eqcheck-<build>-<unit>`);
  136 of 136 stage proofs (`make formal`); 300 upsets with the scrub's
  flops, 1 silent run in an element lane (`make upsets`, on an earlier
  commit); coverage of the changed units on the small build at least 97.9%
  line and 96.6% branch on an earlier commit (`make coverage`,
  `dv/coverage/README.rst`).
- Not met in this release (README, Known issues): the upset campaign has
  one silent run, and mutants m114 and m116 are neither killed nor proved in
  `make mutants`.

## 1.0.0

- Two builds from one source, large (32 channels, `rtl/tad_large.f`) and
  small (16 channels, `rtl/tad_small.f`).
- Units `tad_csr`, `tad_cmd`, `tad_dma`, `tad_spm`, `tad_opf`, `tad_array`
  (eight dot-product-accumulate stages per channel, eight cycles each),
  `tad_acc`, `tad_ppu` (with the depthwise and element-wise lanes) and
  `tad_safe`.
- GEMM, 2-D convolution, depthwise convolution, element-wise (add,
  subtract, multiply, maximum, minimum) and COPY jobs from a descriptor
  ring, with operands resident in the scratchpad or in DRAM.
- INT8 and INT4 operands into INT32, requantized to INT8 or INT4 or kept as
  INT32, and E4M3, E5M2, BF16 and FP16 operands into FP32, converted to
  BF16, FP16, E4M3, E5M2 or FP32.
- Safety mechanisms: SECDED scratchpad and accumulator, mod-3 residue checks
  of the stages, accumulator, requantizer and element lanes, transport
  residues, row valid, B half and write enable checks, delayed lockstep of
  the control, duplicated job flags, parities over the descriptor check's
  results and the command queue, a burst tracker at `m_axi`, a start-up
  self-test, and alarms, error log, abort with its watchdog, resume and skip.
- Verification and sign-off that stand:
  - INT8 GEMM at 91.0% and convolution at 76.7% MAC utilization on the large
    build (`make test`)
  - 99.59% of output-corrupting stuck-at faults of one INT8 stage flagged
    (`make faultgrade`)
  - safety share 13.58% small and 11.83% large, and no failing endpoint at
    2.5 ns in either build (`make synth-small`, `make synth-large`)
  - 128 stage proof tasks and 7 control proofs proved (`make formal`,
    `make formal-ctrl`)
  - 108 mutant rows with none left, 2 of them waived (`make mutants`)
  - every unit of the small build and five of the large build routed with
    no violation, meeting setup and hold at both corners, and proved equal
    to the RTL (`make pnr-<build>-<unit>`, `make eqcheck-<build>-<unit>`)
  - gate-level tests passing on the synthesized small netlist (`make gls`)
  - no silent and no hung run in a 300-run upset campaign on the small
    build (`make upsets`)
- Specification: the interface specification gives an integration section,
  bring-up, submission and recovery sequences, every register's reset value
  and side effects, the fields each job type reads, the self-test's end
  step by step (2,073 cycles after `CTRL.SELFTEST` with a DMA check silent)
  and the minimum full-rate pass length from the B reload's own accounting
  (`TAD_ARRAY_OUT + TAD_CHANNELS + 7` rows, plus one per lost weight read
  grant). `selftest_dma_limit` and `dwconv_short_pass` check these and pass.
- New top-level tests `gemm_unused_words`, `ecc_inj_rearm` and
  `ecc_inj_write_race` (known, see Known issues), and a testbench count of
  B read requests left without a grant.
- Coverage: the whole small list on its coverage model, every unit at
  least 98.1% line and 97.7% branch with all 124 cover point bins, and the
  large model built (in about 12 minutes) and run on 27 of its runs, every
  unit at least 96.9% line and 91.3% branch (`make coverage`).
- The reduced whole-block file list of 4 channels is gone. The block is
  laid out unit by unit.
- The known issues of this release are listed in `README.md` (Known issues).
