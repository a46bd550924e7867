# Tadcaster-NPU

Tadcaster-NPU is the matrix engine of an automotive vision SoC. It is a
weight-stationary systolic array of eight dot-product-accumulate stages per
channel, with 32 channels in the large build and 16 in the small one, and it
has its own SECDED scratchpad, DMA and command processor, residue-checked
arithmetic and a delayed lockstep of its control. The RTL is Verilog-2005,
tested with a SystemVerilog testbench against a Python reference model. The
interface specification (`doc/interface.rst`) gives everything seen at the
ports and registers, and the microarchitecture document
(`doc/architecture.rst`) describes the units.

```
            s_axil                                     m_axi
              |                                          |
          +-------+     ring, doorbell      +-------+  +-------+
          |tad_csr|<----------------------->|tad_cmd|->|tad_dma|
          +-------+                         +-------+  +-------+
              ^                       tile cmds |  ^        |
              |                                 v  | release|
          +--------+    abort          +-------+    |   +-------+
          |tad_safe|<----------------->|tad_opf|<-------|tad_spm|<--+
          +--------+                   +-------+  A, B  +-------+   |
           lockstep,                A words |  B words   scrub      |
           alarms                           v                       |
          +-------+   +---------+    +-------+      +-------+  write-back
          |tad_res|---|tad_array|--->|tad_acc|----->|tad_ppu|------+
          +-------+   +---------+    +-------+      +-------+
           residue alarms,
           self-test
```

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, with the file lists of the two builds (`tad_large.f`, `tad_small.f`), the shared localparams (`include/`) and the behavioural models of the RAM macros (`macros/`) |
| `dv/` | reference model (`model/tad_model.py`, with the float stage and conversions in `model/tad_fp.py`), top-level testbench and tests, unit testbenches of `tad_spm` (and of its background scrub, `scrub/`), `tad_dma`, `tad_mac`, `tad_opf` and the element lanes, assertion checkers, mutants (`mutants/`), the Verilator coverage run (`coverage/`), the stuck-at fault grade (`faultgrade/`) and the upset campaign (`upsets/`) |
| `doc/` | the interface specification (`interface.rst`), the microarchitecture document (`architecture.rst`) and the design review (`design_review.rst`) |
| `sw/` | `tad_regs.h`, the register and descriptor header, and its check against the RTL |
| `model/` | Murphi models of the slot semaphores and the pass pipeline |
| `formal/` | stage proofs per format, multiplier and residue-alarm proofs (`formal/README.rst`), control proofs (`formal/ctrl/`), and the harnesses of mutant equivalence proofs |
| `syn/` | timing constraints, the list of safety registers counted by synthesis (`syn/README.rst`), and the layout settings (`syn/pnr/`) |
| `tools/` | the commands of the simulation, synthesis, layout and equivalence tools, with their versions (`tools/README.rst`) |

## Running

`make lint elab test mutants` is the test command. `.ci/run` installs what it
needs (the Python packages numpy, ml-dtypes and softfloatpy in a venv), runs
it and then runs the control proofs with `make formal-ctrl-ci`, for which
SymbiYosys and its solvers must be on the PATH. `make mutants` also proves
the mutant rows marked proved, so CI needs the synthesis and equivalence
tools as well as the simulator. `MUTANT_JOBS` sets how many mutant
simulations run at once (one per core unless set).

These targets run outside CI:

| target | runs | needs |
|---|---|---|
| `make model` | the Murphi models | rumur |
| `make formal` | the stage proofs | SymbiYosys, the simulator |
| `make formal-ctrl` | the control proofs with their cover task | SymbiYosys |
| `make formal-ref` | the proofs' reference against the Python model | the simulator |
| `make coverage` | line, branch and cover point coverage of the top-level tests | Verilator |
| `make faultgrade` | the stuck-at fault grade of one stage | Yosys, the simulator, kyupy in the Python 3.12 environment that `FAULTGRADE_PYTHON` names |
| `make upsets` | the single-upset campaign | Yosys, the simulator |
| `make mutants-equiv` | the equivalence proofs of mutant rows alone | synthesis, the equivalence tool |
| `make synth` | synthesis of both builds | synthesis |
| `make pnr`, `make eqcheck` | the layout of the units of both builds, and their equivalence to the RTL | synthesis, the router, the equivalence tool |
| `make gls` | the gate-level tests | synthesis, the simulator |

The commands of the simulation, synthesis, layout and equivalence tools are
in `tools/` (`tools/README.rst`).

## Features that work

Each feature below is exercised by at least one top-level test of `make test`.

- GEMM, 2-D convolution (stride, padding with a pad value, dilation),
  depthwise convolution, element-wise and COPY jobs from a descriptor ring.
- INT8 and INT4 operands of either signedness into INT32, with
  requantization (per-channel bias, scale and shift) to INT8 or INT4, or
  INT32 output, with ReLU and clamp.
- Depthwise convolution (INT8 x INT8 per channel into INT32, up to 32 taps,
  the geometry of a 2-D convolution) and element-wise add, subtract,
  multiply, maximum and minimum of two INT8 tensors with per-source zero
  points and scales. Both run in per-channel lanes of the post-processor
  with their own residue checks and are requantized to INT8, INT4 or INT32.
  Element-wise output may overwrite input A.
- E4M3, E5M2, BF16 and FP16 operands into FP32, with exact products,
  alignment in a 97-bit window with a sticky bit, a cut term taken alone
  when the others cancel, one rounding to nearest even per stage, zero,
  infinity and NaN bypass, and denormal inputs flushed. FP32 bias, FP32 sums held across K passes, and conversion to
  BF16, FP16, E4M3, E5M2 or FP32 with round to nearest even, output
  subnormals and a saturate choice, after ReLU or clamp. Elements beyond the
  channel count and K read as zero, so stale NaN bytes in padding never
  reach a sum.
- An eight-cycle stage (`TAD_L` = 8) that passes the zero, infinity and NaN
  flags from stage to stage with the sum.
- Every operand resident in the scratchpad or in DRAM through staging slots,
  with loads, compute and stores overlapped by counting semaphores. B is
  loaded once per job when it fits, and K is split into runs for long
  reductions.
- Safety mechanisms:
  - SECDED on the scratchpad and the accumulator. The accumulator folds its
    word address and a pass generation into the check bits and checks a row
    parity at its write port.
  - Background scrubbing of the scratchpad in cycles that no port wants: one
    32-byte row per read at a programmable interval, correctable words
    written back, each uncorrectable word reported once with `alarm_ue`, an
    interrupt cause and its address, without aborting the running job.
  - A parity on the row address from the PPU pixel counters to the output
    buffer.
  - Mod-3 residue checks of the integer stage sum, every float significand
    product, the accumulator read-modify-write, the requantization multiply
    and every element lane step.
  - Transport residues on the words that pass through the DMA FIFOs and the
    element lanes and on the lane writes into the accumulator.
  - A check of each stage's output valid against the accumulator's row
    sideband, a half tag in the B word residues that a second copy of the
    skew's select takes off, a copy of the accumulator's write enables with
    a parity on the row sideband's control bits, and a start-up fill of the
    accumulator.
  - Delayed lockstep copies of `tad_cmd`, `tad_dma_ctrl`, the A address
    generator, row issue control and B loader of `tad_opf`, and the pixel
    address counters and write-back control of `tad_ppu`, with their
    comparators, in `tad_safe`.
  - The job open and fetch owed flags of `tad_cmd` kept twice and voted with
    the job state, a parity over the descriptor check's held results, a
    parity per reader over each entry of the `tad_opf` command queue, and
    check bits on the lane bus and the lane weight bus.
  - A burst tracker at `m_axi` that completes accepted bursts in the fatal
    state and reports when the engine can be reset alone.
  - A start-up self-test in `tad_res` that makes every residue checker
    (every element lane check included) and lockstep comparator fire.
  - Alarms, error log, abort, halt, resume and skip, an abort watchdog that
    makes the engine fatal when an abort does not end, and performance and
    safety counters.

## Measured results

| figure | value | target | measured by |
|---|---|---|---|
| INT8 GEMM M=256, N=K=128, resident, large build | 91.0% MAC utilization, doorbell to interrupt, and 91.0% with the scrub at INTERVAL 1 | at least 90% | `make test` (gemm_resident_util, gemm_resident_util+scrub) |
| INT8 convolution 28x28x32 to 64, 3x3, stride 1, tensors in DRAM at 150-cycle latency with random backpressure, large build | 76.7%, and 76.7% with the scrub at INTERVAL 1 | at least 75% | `make test` (conv_util, conv_util+scrub) |
| output-corrupting single stuck-at faults of one INT8 stage flagged by its checks | 99.59% (16,238 of 16,305) on release 1.0's stage; this release changed only the stage's float path, and the grade was not run again (`dv/faultgrade/README.rst`) | at least 90% | `make faultgrade` |
| safety logic share of standard-cell area, the scrub counted as safety logic | 11.15% small, 9.53% large (`syn/README.rst`) | under 15% | `make synth-small`, `make synth-large` |
| worst raw setup slack at the slow corner, 2.5 ns (400 MHz) | -4.9 ps small on two endpoints of the element-lane path listed in `syn/allowances.txt` (every other small path at least +27.6 ps), +88.7 ps large with no failing endpoint; the float path of the stages at least +276.4 ps (`syn/README.rst`) | no negative slack | `make synth-small`, `make synth-large` |
| line and branch coverage per unit, small build | in release 1.0, every unit at least 98.1% line and 97.7% branch on the whole small list (139 runs and the known `ecc_inj_write_race`), 15 points not reached, 29 excluded with their reasons (`dv/coverage/README.rst`) | 90% each | `make coverage` (models and runs as it does them, then `coverage.py --report-only --builds small`, which passes) |
| line and branch coverage per unit, large build | in release 1.0, every unit at least 96.9% line and 91.3% branch on 27 of the 144 large runs (the six large-only tests and 21 others); the rest were not run for time (Known issues) | 90% each | `make coverage` (`coverage.py --report-only --builds large --large-all`) |
| line and branch coverage of the units changed in this release, small build | on an earlier commit of this release, before its mends of error handling, the fatal state, padding reads, corrected write-back, the scratchpad grants and the float stage, and not measured again, 37 runs: `tad_spm` 100.0% line and 98.0% branch, `tad_csr` 100.0% and 96.6%, `tad_safe` 98.8% and 98.1%, `tad_res` 98.1% and 99.7%, `tad_acc` 100.0% and 100.0%, `tad_opf` 97.9% and 99.0%, the new bin `scrub_ue_point` hit (`dv/coverage/README.rst`) | 90% each | `make coverage` (the model), then `coverage.py --list dv/coverage/changed_units_final.txt --builds small` |
| cover point bins | in release 1.0, 124 of 124 hit on the small list, the no-grant bin of `cg_spm_contention` by `spm_contention_ecc` | every bin | `make coverage` |
| stage proofs | 136 of 136 tasks proved in one whole run of 1,103 s on 3 jobs, on this release's stage with the 97-bit float window, the isolated term rule and the reworked round step (`formal/README.rst`) | every task proved | `make formal` |
| control proofs | 8 tasks proved unbounded, `spm_scrub_grant` (no scrub grant on a pair that another requester asks for) among them, 36 s for the CI run on 2 jobs; the cover task reached in 829 s outside CI in release 1.0 (`formal/ctrl/README.rst`) | proved | `make formal-ctrl`, `make formal-ctrl-ci` |
| mutants | 123 rows: 102 killed, 17 proved equivalent, m17 and m23 waived, m114 and m116 known (Known issues, `dv/mutants/README.rst`), in the `.ci/run` of d25588b, whose RTL and tests are those of this release | every row killed or proved, at most two waived | `make mutants` |
| routed setup, hold, recovery and removal slack at WC and BC, and router violations, by unit | under the present constraints (reset of a unit timed, outputs held for 50 ps) every unit on both builds meets at both corners, each with every net routed and no router violation; least setup +77.7 ps at WC (large `tad_ppu`), least hold +0.8 ps at BC (small `tad_cmd`), least removal +17.5 ps at WC (large `tad_csr`); `tad_mac`, `tad_spm`, `tad_dma`, `tad_safe` and `tad_res` laid out again on this release's final RTL; some units meet only with the layout settings under Known issues (`syn/pnr/README.rst`) | no negative slack, no violation | `make pnr-small-<unit>`, `make pnr-large-<unit>` |
| routed netlist against RTL | proved for every unit of both builds (`tad_safe` with plain controls in place of the control rule, `syn/pnr/README.rst`) | proved | `make eqcheck-small-<unit>`, `make eqcheck-large-<unit>` |
| routed slack between units (whole block) | not measured: the block is laid out unit by unit, which the requirements allow past 40,000 cells, so paths between units are timed in synthesis only | no negative slack | `make pnr` |
| gate-level tests from unknown state, small build | not run on this release's RTL; in release 1.0 gemm_groups, conv_bf16 and selftest passed on the synthesized netlist with every control output known after reset (`syn/README.rst`) | pass | `make gls` |
| single register upsets in the control of `tad_cmd`, `tad_opf`, `tad_array`, `tad_acc`, `tad_ppu` and the scratchpad scrub, with the scrub on at INTERVAL 1, small build, 300 runs at seed 2 over 44,732 candidate bits, measured on commit 737d787, whose RTL differs from this release only in how two partial products of the element lanes are written, which gives the same function | masked 255, detected 41, silent 1, hung 0, and 3 scrub reports of a good word with the job right; the silent run is an element lane's operation kind, which the residue prediction follows (known test `upset_dw_elem_kind`, `dv/upsets/README.rst`); 40 more runs on the scrub control alone (80 bits) gave 33 masked and 7 such reports | no silent and no hung run | `make upsets UPSET_RUNS=300 UPSET_SEED=2 UPSET_JOBS=3`, and for the scrub control `UPSET_RUNS=40 UPSET_SEED=3` with the `UPSET_ARGS` of `dv/upsets/README.rst` |
| lint, elaboration, tests and mutants, both builds | `.ci/run` on a clean clone of d25588b with an empty HOME passed in 42 min 24 s on eight cores: lint and elaboration of both builds, `make test` with 626 register header checks, every unit test and 390 top-level runs passed, 0 failed and 1 known (`upset_dw_elem_kind`), `make mutants` as above and `make formal-ctrl-ci` with its 8 tasks proved; later commits change only documents and the reasons in the mutant waiver table | pass | `.ci/run` (`make lint`, `make elab`, `make test`, `make mutants`, `make formal-ctrl-ci`) |

These figures have no stated target:

| figure | value | measured by |
|---|---|---|
| BF16 GEMM M=256, N=K=128, resident, large build (512 MACs per cycle is full rate) | 86.0% | `make test` (gemm_bf16_util) |
| resident 3x3 depthwise convolution, large build | 0.988 rows issued per busy cycle | `make test` (dwconv_util) |
| resident element-wise job of 384 pixels, large build | 0.805 rows issued and 0.402 output rows per busy cycle | `make test` (eltwise_util) |
| self-test length, from the cycle in which `s_axil` takes the CTRL.SELFTEST write to the first cycle with `irq` high, its 80-cycle wait included | 1,132 or 1,133 cycles large, 1,070 or 1,071 small, the shorter when the last scratchpad access of a job's DMA wrote data read from DRAM (a self-test leaves this as it was) and the longer after a reset, the same for a self-test written within 100 cycles of a lockstep-driven fatal entry as for one written long after | `make test` (selftest, selftest_repeat_length, scrub_through_jobs, selftest_fatal_lockstep) |
| self-test length with one DMA check blinded, counted the same way | 2,073 cycles on both builds, the figure that the interface specification (Self-test) derives step by step | `make test` (selftest_dma_limit) |
| idle scrub sweep, from one SWEEPS increment to the next | exactly 16,384 x max(INTERVAL, 4) cycles large and 4,096 x max(INTERVAL, 4) small, checked at INTERVAL 1 and 6 with SCRUB_ROW read at exact cycles | `make test` (scrub_sweep_time) |
| minimum full-rate pass length | 105 rows large, 89 small, plus one per weight read that loses its bank pair (interface specification, Using the engine) | `make test` (dwconv_short_pass) |

## Known issues

- Element lane operation kind: `upset_dw_elem_kind` fails on the small
  build and is listed known (`make test`). An upset of the operation kind
  that an element lane carries from stage to stage (240 bits on the small
  build) changes the lane's result and its residue prediction alike, so a
  depthwise job ends as a success with one wrong byte. The upset campaign
  found it (`dv/upsets/README.rst`). A parity on the kind, or a check of
  it against the job's configuration, is not built yet.
- Scrub reruns of the injection tests: the `+scrub` entries of the test
  list run each injection test with the scrub at INTERVAL 1 and expect the
  events of the plain test. The model pauses the scrub from the doorbell of
  a job that leaves a bad word behind (other than the protected word of the
  last injection) until that word is gone, because it does not predict the
  scrub's own reports of such words. `end_hold_alarm+scrub` and
  `spm_contention_ecc+scrub` therefore run with the scrub paused for most
  of their jobs.
- An upset of the scrub's row register or of its read flags can make it
  report a good word, which the interface allows for a fault in the scrub
  control, and a driver then restores resident tensors for nothing (3 of
  the 300 runs of `make upsets`, `dv/upsets/README.rst`).
- Scrub report table: it holds 8 words, and an uncorrectable word found
  while it is full is reported again on every sweep (interface
  specification, Background scrubbing). The case of a word whose correction
  is queued (design review row S5) is tested only in the scrub's unit
  testbench (`tb_scrub`, test `double_queued`), because its timing cannot be
  placed from the top. The latency from a SCRUB_CTRL write to the first
  scrub read is not specified, so `scrub_ctrl_changes` checks the row
  reached soon after an enable only within 16 cycles; every rate and sweep
  check after that is exact.
- The reference model raises ALARM.CE when an injection is taken rather
  than when the word is read, and sets IRQ_STATUS.ALARM_CE on every
  corrected error where the interface specification sets it only when
  `alarm_ce` rises. The tests that depend on this wait on the ring head
  instead. The order among ports in which the error log takes one of
  several uncorrectable scratchpad words is tested only in `tb_spm`.
- Coverage: the large build's figures, from release 1.0, rest on 27 of its
  144 runs, because its model, compiled with `-O0` so that it builds in
  minutes, took over an hour for the longest test, and the rest of its list
  was not run.
  `make coverage` on both builds has therefore not passed as one run.
  Coverage stays out of CI: its models take about 20 minutes to build and
  the small list about 6 CPU hours (`dv/coverage/README.rst`).
- Layout: the whole small build (about 1.5 million cells) was not laid out,
  because the run ran out of memory here, so paths between units are timed
  only in synthesis. `make pnr` lays out units alone, which the
  requirements allow past 40,000 cells, and no reduced build of the whole
  block is kept, because the RTL takes no fewer than 16 channels
  (`syn/pnr/README.rst`). The lockstep copies, the burst tracker, the
  residue alarm collector and the self-test are laid out with `tad_safe`
  and `tad_res`. The reset synchronizer sits in `tad_top` outside every
  unit, so no layout places it.
- The routed `tad_safe` is proved equal to its RTL with plain clock and
  clear controls required in place of the equivalence tool's control rule,
  because that rule gives no answer on a unit with a reset synchronizer
  inside (`syn/pnr/README.rst`, `tools/README.rst`). Synthesis merges the
  first stage of the seven reset synchronizers of the lockstep copies in
  `tad_safe` into one register, so the copies share that flop.
- Synthesis timing: the element lanes' low partial product
  (`tad_ppu_elem_part0_s5[20]`) misses by 4.9 ps on two endpoints in the
  small build on this release's final RTL. It met by 18.0 ps on an earlier
  commit and missed by 8.4 ps and 4.7 ps in other runs, because its slack
  moves with how the rest of the design is optimized. Two RTL rewrites gave the same netlist, and
  `syn/allowances.txt` keeps the 8.4 ps figure as an allowed miss (`make
  synth-small`, `syn/README.rst`). The routed `tad_ppu` meets.
- Coverage of the units changed in this release rests on 37 small-build
  runs of the tests that exercise them, not on the whole list. A first
  measurement on an earlier commit, before the scrub's error tests were
  merged, had `tad_csr` at 89.7% branch coverage (`dv/coverage/README.rst`).
  The figures come from before the later mends of this release, which
  changed `tad_mac`, `tad_spm`, `tad_dma`, `tad_safe` and `tad_res`, and
  coverage was not measured again on the final RTL.
- Layout settings: `tad_acc`, `tad_opf` and `tad_ppu` of both builds and the
  large `tad_spm` meet hold only with a second hold repair, because the
  flow's repair stops at 20% new buffers, and both builds of `tad_spm` need
  a timing mode for each corner. The small `tad_spm` meets hold at BC only
  with a hold margin of 40 ps, and `tad_res` places its pins on every track
  (`syn/pnr/README.rst`, `syn/pnr/config.mk`).
- The gate-level tests were not run on this release's RTL.
- The no-grant bin of the scratchpad contention cover point (all four ports
  request and none is granted) was hit by `spm_contention_ecc` through an
  aged corrected write-back. With the reads now held while the write-back
  queue could overflow, the write-back no longer ages in that test, and the
  bin was hit in none of its runs on this release's final RTL (grant
  patterns printed by `make test`). `make coverage` was not run to see
  whether another test reaches it.
- The gate-level tests run on the synthesized netlist of the small build,
  not a routed one, and without the unit checkers, fault sites and upset
  sites, which name RTL hierarchy (`syn/README.rst`).
- The targets listed under Running as outside CI, and the cover task of
  `make formal-ctrl`, are not part of CI because of their run time or tools.
- Some checks are made to fire by no top-level test, so the feature list
  leaves them out. They are the scratchpad's address fold (fired in
  `tb_spm`), the stage's A word parity (in `tb_mac`), the transport residues
  outside the DMA FIFOs and the element lanes (some of them in `tb_mac`,
  `tb_opf` and `tb_spm`) and the copy of the accumulator's capture enable.
- Single upsets: the campaign samples 300 of the 44,732 candidate bits of
  the small build, each at one cycle, and skips RAMs, SECDED code words and
  data words with a residue or check companion (`make upsets`,
  `dv/upsets/README.rst`).
- Two safety events in one cycle are tested for four pairs
  (`safety_order_residue_lockstep`, `safety_order_transport_lockstep`,
  `safety_order_ecc_lockstep`, `safety_order_ecc_transport`), but not for
  both ECC_UE kinds or for WATCHDOG against another event. The testbench
  cannot place an accumulator read error in a chosen cycle, and no test
  places the watchdog expiry, which comes 4,099 cycles after a failing
  response, beside another event. The four tests pass on both builds, and they
  read ERR_INFO.OVERFLOW only during the abort, where it is clear, not after
  the job end that sets it.
- Stage proofs hold reset inactive and fix the format per task, and the
  residue fact of the significand products rests on the exhaustive sweep
  (`make formal`, `formal/README.rst`).
- The slot count bounds are proved only for jobs that start with no read
  owed, because the invariant that a normal job end leaves none owed is not
  written. `job_starts_clean` checks it in every top-level test
  (`make formal-ctrl`, `formal/ctrl/README.rst`).
- Mutants m17 and m23 are waived, and the proofs of m92, m94, m104 and m105
  rest on harness facts read from the RTL, not proved (`make mutants`,
  `dv/mutants/README.rst`). The new rows m114 and m116 change reset values
  that are never used and survive their tests. m114 was proved equivalent
  outside CI in 970 s, too long for `make mutants`, and m116's proof gave
  no answer in 1,800 s, so both are listed known in the table.
- The float path checks only its significand products, the FP32 words in
  flight and the bypass flags, so a fault in the stage's decode, exponent,
  alignment, addition, normalization or rounding logic, or in the float
  activation and conversion of `tad_ppu`, gives a wrong result with no alarm.
- The stage's residue check is taken at its s4 sum, so a fault in the
  output registers is caught only by the next stage (64 of the 67 escapes of
  `make faultgrade`), and some faults escape mod 3
  (`dv/faultgrade/README.rst`).
- The checks added in release 1.0 miss an even number of flipped bits under
  one parity bit and a few other single faults, the end ready flag of
  `tad_cmd` has no duplicate, and the self-test reaches only the lane and
  weight bus parities among them (microarchitecture document, Safety
  mechanisms).
- The accumulator address control has no lockstep, so two rows that swap
  their words on an even number of wrong row bits pass its row parity, and
  the address fold misses a few wrong addresses (microarchitecture document,
  Address folding).
- The element lanes miss a stuck byte-select register, a multiplier input
  pin fault when the depthwise weight is a nonzero multiple of 3, and a
  fault on `m` of an element-wise multiply whose seed is a multiple of 3,
  and a lane's result check comes a cycle after its result has left
  (microarchitecture document, Depthwise and element-wise lanes).
- The self-test blinds the subtract, minimum and multiply predictions
  together (they share the result check), holds lane transport alarms for
  its whole run after its wait, drops a real lockstep mismatch in its
  10-cycle comparator step, overwrites 32 bytes of the scratchpad when
  software starts it, and after a time-out leaves the datapath state
  unknown until reset (microarchitecture document, Start-up self-test).
- An element-wise job writes at most one output row every two cycles,
  because each output row needs an A row and a B row (`make test`,
  eltwise_util). A failed in-place element-wise job must not be resumed, and
  nothing in ERR_INFO says that output was already written.
- A lockstep pair cannot get back in step without a reset, so after an upset
  that survives the abort the engine becomes fatal.
- STATUS.FILLED follows the zero-fill, not the end of the start-up
  self-test, so a doorbell rung at FILLED waits for the self-test. conv_util
  rings it then, and its figure includes that wait.
- BF16 GEMM reaches 86.0% (`make test`, gemm_bf16_util), mostly because a
  16-bit output row needs two write-back grants and waits for output-buffer
  credit.
