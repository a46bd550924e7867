# Tadcaster-NPU

Tadcaster-NPU is the matrix engine of an automotive vision SoC: a
weight-stationary systolic array of eight dot-product-accumulate stages per
channel (32 channels, or 16 in the small build), with its own SECDED
scratchpad, DMA and command processor, residue-checked arithmetic and a
delayed lockstep of its control. It is written in Verilog-2005 and tested
with a SystemVerilog testbench and a Python reference model.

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
           lockstep,                A words |  B words              |
           self-test                        v                       |
              |   +---------+        +-------+      +-------+  write-back
              +---|tad_array|------->|tad_acc|----->|tad_ppu|------+
                  +---------+        +-------+      +-------+
```

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design; `tad_large.f` and `tad_small.f` select the two builds, `include/` holds the shared localparams, `macros/` the behavioural models of the RAM macros |
| `dv/` | reference model (`model/tad_model.py`, with the float stage and conversions in `model/tad_fp.py`), top-level testbench and tests, unit testbenches of `tad_spm`, `tad_dma`, `tad_mac`, `tad_opf` and the element lanes, assertion checkers, mutants, the Verilator coverage run (`coverage/`) and the stuck-at fault grade (`faultgrade/`) |
| `doc/` | `interface.rst` (ports, registers, descriptors: what software and the SoC see), `architecture.rst` (the units), `design_review.rst` |
| `sw/` | `tad_regs.h`, the register and descriptor header, and its check against the RTL |
| `model/` | Murphi models of the slot semaphores and the pass pipeline |
| `formal/` | stage proofs per format, multiplier and residue-alarm proofs (`formal/README.rst`), control proofs (`formal/ctrl/`), and the harnesses of mutant equivalence proofs |
| `syn/` | timing constraints, the list of safety registers counted by synthesis, and the layout settings (`syn/pnr/`) |
| `tools/` | the commands of the simulation, synthesis, layout and equivalence tools, with their versions (`tools/README.rst`) |

## Running

`make lint elab test mutants` is the test command; `.ci/run` installs what it
needs (Python packages numpy, ml-dtypes and softfloatpy in a venv), runs it
and then runs the control proofs with `make formal-ctrl-ci` (SymbiYosys and
its solvers must be on the PATH). `make mutants` also runs the equivalence
proofs of the mutant rows marked proved, so CI needs the synthesis and
equivalence tools as well as the simulator. `MUTANT_JOBS` sets how many
mutant simulations run at once (one per core unless set).
Outside CI: `make model` runs the Murphi models (needs `rumur`), `make formal`
the stage proofs, `make formal-ctrl` the control proofs with their cover task,
`make formal-ref` checks the proofs' reference against the Python model,
`make coverage` the Verilator coverage run, `make faultgrade` the stuck-at
fault grade (Yosys and kyupy, with `FAULTGRADE_PYTHON` naming a Python 3.12
environment that has kyupy), `make mutants-equiv` the equivalence proofs of
mutant rows alone, `make upsets` the single-upset campaign (Yosys, see below),
`make synth` the synthesis of both builds, and `make pnr`, `make eqcheck`
and `make gls` the layout of the units of both builds, their equivalence to
the RTL and the gate-level tests. The commands of the simulation, synthesis,
layout and equivalence tools are in `tools/` (`tools/README.rst`).

## Features that work

- GEMM, 2-D convolution (stride, padding with a pad value, dilation),
  depthwise convolution, element-wise and COPY jobs from a descriptor ring.
- Depthwise convolution (INT8 x INT8 per channel into INT32, up to 32 taps,
  the geometry of a 2-D convolution) and element-wise add, subtract,
  multiply, maximum and minimum of two INT8 tensors with per-source zero
  points and scales, both in per-channel lanes of the post-processor, with
  their own residue checks, requantized to INT8, INT4 or INT32. Element-wise
  output may overwrite input A.
- An eight-cycle stage (`TAD_L` = 8): one wide step per cycle on the float
  path, zero, infinity and NaN flags passed from stage to stage with the sum.
- INT8 and INT4 operands of either signedness into INT32, with
  requantization (per-channel bias, scale and shift) to INT8 or INT4, or
  INT32 output, ReLU and clamp.
- E4M3, E5M2, BF16 and FP16 operands into FP32 at one row per cycle (1,024
  FP8 or 512 16-bit MACs per cycle on the large build): exact products,
  alignment in a 49-bit window with a sticky bit, one rounding to nearest
  even per stage, zero, infinity and NaN bypass, denormal inputs flushed.
  FP32 bias, FP32 sums held across K passes, and conversion to BF16, FP16,
  E4M3, E5M2 or FP32 with round to nearest even, output subnormals and a
  saturate choice, after ReLU or clamp. Elements beyond the channel count
  and K read as zero, so stale NaN bytes in padding never reach a sum.
- Every operand resident in the scratchpad or in DRAM through staging slots,
  with loads, compute and stores overlapped by counting semaphores; B loaded
  once per job when it fits; K split into runs for long reductions.
- Safety: SECDED scratchpad and accumulator with the word address folded into
  the check bits, a pass generation folded into the accumulator's and a row
  parity check at its write port, and a parity on the row address from the
  PPU pixel counters to the output buffer; mod-3 residue checks of the integer stage
  sum, every float significand product, the accumulator read-modify-write and
  the requantization multiply; transport residues on every word in flight and
  a parity check of each stage's A input; a check of every stage's output
  valid against the accumulator's row sideband, a half tag in the B word
  residues that a second copy of the skew's select takes off, and a copy of
  the accumulator's capture and write enables with a parity on the row
  sideband's control bits, and a start-up fill of the accumulator; delayed
  lockstep copies of
  `tad_cmd`, `tad_dma_ctrl`, the A address generator, row issue control and B
  loader of `tad_opf` and the pixel address counters and write-back control
  of `tad_ppu`; the job open and fetch owed flags of `tad_cmd` kept twice
  and voted with the job state, and a parity over the descriptor check's
  held results; a parity per reader over each entry of the `tad_opf` command
  queue, and check bits on the lane bus and the lane weight bus; residue
  checks of every element lane step; a burst tracker
  at `m_axi` that completes accepted bursts in the fatal state and reports
  when the engine can be reset alone; a start-up self-test that makes every
  residue checker (every element lane check included) and lockstep
  comparator fire; alarms, error log, abort,
  halt, resume and skip, the abort watchdog over every pending abort and the
  fatal state; performance and
  safety counters.

## Measured results

| figure | value | target | measured by |
|---|---|---|---|
| INT8 GEMM M=256, N=K=128, resident, large build | 91.0% MAC utilization, doorbell to interrupt | at least 90% | `make test` (gemm_resident_util) |
| INT8 convolution 28x28x32 to 64, 3x3, stride 1, tensors in DRAM at 150-cycle latency with random backpressure, large build | 76.7% | at least 75% | `make test` (conv_util) |
| BF16 GEMM M=256, N=K=128, resident, large build (512 MACs per cycle is full rate) | 86.0% | none stated | `make test` (gemm_bf16_util) |
| resident 3x3 depthwise convolution, large build | 0.988 rows issued per busy cycle | none stated | `make test` (dwconv_util) |
| resident element-wise job of 384 pixels, large build | 0.805 rows issued and 0.402 output rows per busy cycle | none stated | `make test` (eltwise_util) |
| self-test length, from a CTRL.SELFTEST write to its interrupt | 1,053 cycles large, 991 small | none stated | `make test` (selftest) |
| worst raw setup slack at the slow corner, 2.5 ns | +23.9 ps small and +39.5 ps large with no failing endpoint in either build, and the layout estimate meets by 6.3 ps small and 96.2 ps large | no negative slack | `make synth-small`, `make synth-large` |
| safety logic share of standard-cell area (safety modules plus the safety registers of other units) | 13.58% small (13.20% in safety modules, 0.38% in other units' registers) and 11.83% large (11.51% and 0.32%) | under 15% | `make synth-small`, `make synth-large` |
| output-corrupting single stuck-at faults of one INT8 stage flagged by its checks | 99.59% (16,238 of 16,305) on this release's stage | at least 90% | `make faultgrade` |
| line and branch coverage per unit, small build | every unit at least 98.1% line and 97.7% branch on 134 of the 137 runs of the small list of this release (the two known failures leave no data, and `spm_contention_ecc` did not end), 17 points not reached, 29 excluded with their reasons (`dv/coverage/exclusions.txt`) (`dv/coverage/README.rst`) | 90% each | `make coverage` (run as its model builds, `coverage.py` and `coverage.py --report-only`, `dv/coverage/README.rst`) |
| line and branch coverage per unit, large build | not measured: the large model was converted (750 s) but its compile was stopped unfinished | 90% each | `make coverage` |
| cover point bins | 123 of 124 hit on the small list; the no-grant bin of `cg_spm_contention` comes only from `spm_contention_ecc`, whose Verilator run was stopped before it ended, so no coverage run has counted that bin, while the test samples it in the simulator on both builds (Known issues) | every bin | `make coverage` |
| stage proofs | 128 of 128 tasks proved in one whole run: multipliers, product facts with the residue fact by an exhaustive sweep, the integer lemma chain (s2, terms, compressor tree, s3, s4, output) for INT4 and INT8 with every signedness pair, the float lemma chain from s2 to the output for E4M3, E5M2, BF16 and FP16, float special rows, corner covers, the residue lemmas, and the INT4, INT8, FP8 and FP16 alarms. The integer alarm tasks took 62 to 79 s each. The run took 1,369 s on 2 jobs (`formal/README.rst`). The multiplier facts also run as concurrent assertions in every stage of the top-level tests | every task proved | `make formal` |
| control proofs | 7 tasks proved unbounded: slot counts within 0 to 2 for jobs that start with no read owed (Known issues), slot return after an abort, abort bound, job-end hold, `m_axi` stability and outstanding limits, burst tracker in the fatal state; each in 75 s or less, 71 s for the CI run on 2 jobs; the cover task reached a job whose LOAD takes A and B slots and an abort after an A slot was taken in 829 s, outside CI (`formal/ctrl/README.rst`) | proved | `make formal-ctrl`, `make formal-ctrl-ci` |
| routed setup and hold slack at WC and BC, by unit | `tad_csr`, `tad_cmd`, `tad_dma`, `tad_spm`, `tad_opf`, `tad_ppu`, `tad_safe` and one `tad_array` stage (`tad_mac`) of the small build meet both at both corners, worst +65.2 ps setup at WC (`tad_spm`) and +4.2 ps hold at BC (`tad_opf`); the small `tad_acc` meets both with the second hold repair (+137.0 ps setup at WC, +19.3 ps hold at BC); of the large build `tad_mac`, `tad_spm`, `tad_opf`, `tad_acc` and `tad_ppu` meet both at both corners, worst +59.9 ps setup at WC and +6.1 ps hold at BC (`tad_acc`), `tad_spm` only with a timing mode for each corner (+127.3 ps setup at WC, +8.8 ps hold at BC, Known issues); every unit routes with no router violation; each unit in `syn/pnr/README.rst` | no negative slack, no violation | `make pnr-small-<unit>`, `make pnr-large-<unit>` |
| routed netlist against RTL | proved for the nine units of the small build (`tad_acc` at both densities) and for `tad_mac`, `tad_spm`, `tad_opf`, `tad_acc` and `tad_ppu` of the large build | proved | `make eqcheck-small-<unit>`, `make eqcheck-large-<unit>` |
| routed slack between units (whole block) | not measured: the block is laid out unit by unit, which the requirements allow past 40,000 cells, so paths between units are timed in synthesis only | no negative slack | `make pnr` |
| gate-level tests from unknown state, small build | gemm_groups, conv_bf16 and selftest pass on the synthesized netlist of this release's RTL, with every control output known after reset in each of the 35,357, 25,995 and 11,424 cycles the checker took | pass | `make gls` (netlist built by it, the three tests then run at once with the same script) |
| single register upsets in the control of `tad_cmd`, `tad_opf`, `tad_array`, `tad_acc` and `tad_ppu`, small build, 300 runs at seed 1 | masked 258, detected 42, silent 0, hung 0 on this release's tree, with no alarm with a success, no error without an alarm, no wrong next job and no checker assertion | no silent and no hung run | `make upsets` |
| mutants | 108 rows: 90 killed by their tests (m56 by `axi_w_early`, m03 by `desc_checks`), m23 and m17 waived, 16 proved equivalent, none left, in one whole `make mutants` run on this release's RTL (simulations 73.1 min on 3 jobs of a heavily loaded machine, then the 16 proofs in 54 s). A whole `make mutants-equiv` run took 52 s, which is about what the proofs add to `make mutants`. The four rows that came back were first run alone from a table of only them (m03 also against gemm_dram_bp, which it survived). m99 was also proved on the whole `tad_acc`, outside CI because of its time (`make mutants-equiv EQUIV_ROWS=m99:tad_acc`, 717 s large, and 457 s small with `EQUIV_BUILD=small`) | every row killed or proved, at most two waived | `make mutants`, `make mutants-equiv`, `dv/mutants/run.py --table` |

Mutants: the rows of `dv/mutants/mutants.tsv` are deliberate test bugs,
each applied to a copy of the RTL and run against its test (`make mutants`).
Every row of the table is run, and a row whose test is not in
`MUTANT_TESTS` fails the target. The rows that `dv/mutants/waivers.tsv`
marks proved are then proved equivalent again in the same run, each on the
module or harness that `EQUIV_ROWS` in the Makefile names, and such a row
counts as proved only if its proof passed in that run. The target ends with
one line that counts the rows killed, proved, waived, known and failed, and
it fails when any row is failed. A row that does not build, whose line has
gone or whose test ran out of wall-clock time is failed, while the
testbench's cycle watchdog is a kill.

Twenty-nine rows (m80 to m108) were drawn in this release with
`draw.py --units`, three from each new safety module and two from the lane
check bit generator, which has only two lines the operators apply to. Rows
whose lines moved follow them (`draw.py --follow`). In earlier releases
m01, m08, m21, m28, m29, m31, m46, m48 and m64 to m66 followed their lines,
m28 into `tad_ppu_pix` and m29 into `tad_res_requant`. m08 kept its text on
line 162, but since the run length became a registered product that adder
only takes each burst off the run that is left. m47 left the table with its
rewritten line, and m79 was drawn in its place.

Four rows had left the table in earlier releases while their faults were
neither killed nor proved. They are back under their own ids with their
old faults:

| row | fault when it left | fault now | result |
|---|---|---|---|
| m03 | `fmt_float <= 1'b0` to `1'b1` in `tad_cmd_check`, the default of the float flag of the format check, which went away when the float formats became legal | `fmt_bad <= 1'b1` to `1'b0` on line 606, the default of the format decision | survived gemm_dram_bp, killed by desc_checks |
| m04 | `<` to `<=` in the pass-through bound of the carry-save tree of `tad_dma_agen` that reduced lines x length to the run length, gone with the tree | the low partial product of the run length on line 218 takes `tad_dma_agen_lines[8:0]` instead of `[7:0]` | killed by unit-dma-large |
| m17 | `&&` to `\|\|` before `tad_array_valid` in the capture valid of `tad_acc`, waived then | the same operator on line 381, where that expression now ends | survived gemm_groups, waived |
| m47 | `>` to `>=` in the seed compare of `tad_ppu_elem`, on `tad_ppu_elem_seed_s3` | the same compare on line 282, now on `tad_ppu_elem_seed_s4` | killed by eltwise |

m17 and m47 keep their faults on the lines that hold the same expressions
today. The jobs of the old m03 and m04 lines are done by other code now, so
we put the nearest fault of the same kind on the line that does each job. For
m03 that is the default of `fmt_bad`, which every legal pairing overrides,
so flipping it lets a descriptor with unlike A and B formats through. For
m04 the run length is now formed from two registered partial products, of
the low and the high byte of the line count (lines 218 and 219), added on
line 157. The old fault let the tree pass one row more, and the new one lets
the low product take one line count bit more, which counts bit 8 twice.
m03 names desc_checks, whose INT8 by INT4 descriptor it lets run, because
gemm_dram_bp holds no illegal format pairing. The new rows were first run
alone from a table of only them (`dv/mutants/run.py --table`).

m17 survived gemm_groups, and we see no test that could kill it. Lane rows
pass down the skew lines with their stage valids low, so without a fault
the array valid is set exactly when the sideband entry at the capture holds
a valid row that is not a lane row, and the OR gives the same capture valid
as the AND. A fault that raises the array valid with no row is caught by the
stage valid check, so the job ends with TRANSPORT in both copies, and the
mutant then also captures the stale row. We know of no test that tells the
two apart after the recovery, but that was not proved. A proof on a harness
of `tad_acc` that built the array valid from a delay line of the issue valid
did not finish, so m17 is waived again, as it was before it left.

A row that no test can reach is proved equivalent on its module, or where
the module alone is not enough, on the unit that instantiates it or on a
harness in `formal/mutants/`. The harnesses give a module without a clock
its clock pin (`tad_res_bhalf_env`), or build the valids that gate a compare
the way the engine builds them, so a reset value that never meets a compare
drops out: the stage valids of `tad_opf_skew` for the B half select copy, a
reset delay line of the issue valid for `tad_safe_acc`, and the lane valid
pipe of `tad_ppu` for `tad_safe_row_parity`. m99 was also proved on the
whole of `tad_acc`, whose own sideband delay line gives the valids that gate
the compares of `tad_safe_acc` (`make mutants-equiv EQUIV_ROWS=m99:tad_acc`,
717 s on the large build). `make mutants` keeps it on its harness, which
takes seconds. Each row in
`dv/mutants/waivers.tsv` names the assumption its proof rests on. We
checked that the same rows are not equivalent on the bare modules, so the
unit and the harnesses carry the proofs.

m104 and m105 were also tried on the whole of `tad_ppu` of the small build
(125,047 cells), and both proofs ended with no answer when the search used up
its share of the 1,800 s budget, after 1,484 s and 1,503 s (`make
mutants-equiv EQUIV_BUILD=small EQUIV_ROWS="m104:tad_ppu m105:tad_ppu"`).
They stay on their harness. m92 and m94 were not tried on a unit, because the
select copy and the stage that registers the B residue meet only in
`tad_top`, over a million cells, far beyond what one proof here takes. m100
was also proved on the small `tad_acc` (72 s, same command) but stays on its
bare module, whose proof leaves every input free.

m56 changes the beat count that the burst tracker keeps when W beats have run
ahead of their AW, which the memory model allowed only after it gained a
mode that takes W before AW (`axi_w_early`).

The safety share counts the residue, ECC, parity, lockstep, burst tracker
and self-test modules whole (every `tad_res_*`, `tad_safe_*`,
`tad_secded*` and `tad_<unit>_res_*` module that a unit instantiates, with
the requantizer checks in `tad_res_requant` and the PPU row address parity
in `tad_safe_row_parity`), and adds the flip-flops that hold safety bits in
other units (residue columns of the A FIFO, B buffers, skew registers, DMA
read FIFO and write-back queue, stage residues, check bits and syndromes,
generation and parity bits, alarms and self-test results), found by name in
the netlist from the list in `syn/safety_regs.txt`, which gives a reason for
each pattern. A pattern that
matches nothing fails the report. Check bits held in RAM macros are not
standard cells and are not counted.

The small build first missed the share target, so the safety logic was made
smaller twice without changing what any check sees. The integer and float
alarm pipes of each stage's residue check were merged after s5 (15.04% to
15.00% on an earlier tree). Then the residue generators (`tad_res_gen` and
the float product check in `tad_res_fp`) were changed to add their base-4
digits as plain binary numbers and fold the total once, instead of reducing
mod 3 at every level of the tree. That took the small build from 15.07% to
13.60% on the tree of that change (`make synth-small`), mostly in the
stages, whose `tad_res_stage` and `tad_res_fp` together came to 22 um2 less
per stage. The old and new netlists of both modules were compared and found
equivalent. The large build was last measured at 13.33% before this
release's checks and the smaller generators (`make synth-large`). Its fall
to the figure of the table is about what 22 um2 less in each of its 256
stages gives (1.4% of its standard-cell area).

The fault grade synthesizes one stage with Yosys, with its registers turned
into wires and the format held at INT8, and simulates every single stuck-at
fault with kyupy on the 266,284 INT8 rows that tb_mac drives. A fault counts
as output-corrupting when some row gives a wrong sum, and as flagged when the
residue or transport alarm rises on such a row. Faults on the flip-flops' own
pins, the valid pipe, the format decode and the float path are not modelled.
The 198 rows into which tb_mac injects a fault of its own are left out. The
grade of the table took 381 s. kyupy compiles its simulator with numba when
numba is installed beside it, as it was for that run.

The upset campaign (`make upsets`, outside CI; `UPSET_RUNS`, `UPSET_SEED`
and `UPSET_JOBS` set its size, seed and parallel runs) flips one register
bit once per run, at a random cycle between the doorbell and the interrupt
of a short job on the small build, and lets the register evolve from there.
The register list comes from the design: Yosys reads `rtl/tad_small.f`,
and every flip-flop (and clocked register array) under `u_cmd`, `u_opf`,
`u_array`, `u_acc` and `u_ppu` is listed into `build/upsets/registers.txt`
with the reason for each one left out. In the array only the valids, selects
and formats are candidates, because its data words carry residues. Bits held
in RAMs (the `tad_ram_*` wrappers and the macro models) are left out, and so
are SECDED code words and every data word with a residue or check companion:
a register in the word's own scope, or in the `u_res` instance below it,
named after the word with `_res`, `_chk`, `_ecc` or `_par` before its stage
suffix (`seed_s1` beside `seed_res_s1`), or with the residue module's prefix
and the last two parts of the name alike (`tad_res_elem_seed_res_s1` for
`tad_ppu_elem_seed_s1`), or one of a numbered family (`bbuf_word0` beside
`bbuf_res0`). The checkers' own registers stay in. The testbench is built
once with a table of every candidate, and each run picks its site from the
action list.

The five jobs are an INT8 GEMM, an INT8 convolution with padding, a BF16
GEMM, a depthwise convolution and an element-wise add, all in DRAM
(`dv/tests/cases/upset_common.py`). Runs go round the jobs and the units in
turn, and the bit is drawn among the unit's candidate bits. After the job
the testbench reads the outcome, then takes the recovery that the
specification gives: a reset after a fatal state or a lockstep or watchdog
alarm, otherwise a clear of the alarms and the log and a resume, which runs a
failed job again. A second job then runs, and both outputs are checked
against the model. The job with the upset may send beats with no byte
strobe, as a fatal engine does to drain its bursts. A run is masked (right
output, no alarm), detected (alarm, the job ended with its error, both jobs
right after the recovery), silent (success with a wrong output) or hung (the
testbench's cycle watchdog, three times the clean run's cycles plus 20,000).
An alarm with a
success, an error with no alarm, a wrong job after the recovery and a
checker assertion are counted on their own. A run that cannot be sorted
fails the campaign. Each silent or hung run has a named test
(`upset_*` in `dv/tests/list.txt`) that repeats its job, site, bit and cycle.

The unit checkers are written for a unit that holds no upset, and an upset
of, say, the ring head breaks the `tad_cmd` checker's `head_moves` even when
the design handles it. So the testbench turns off every assertion under the
unit it flips a bit in (`$assertoff` on `tb_top.dut.u_cmd`, for example) and
turns them on again when the recovery resets the engine. The other units'
checkers stay on throughout, and nothing is turned off in a test without an
upset, so a checker assertion in the campaign is one that fires outside the
upset unit or after the reset. The named upset tests run the same way.

The campaign of the table listed 5,505 candidate bits in `tad_cmd`, 12,963
in `tad_opf`, 4,616 in `tad_array`, 1,984 in `tad_acc` and 19,420 in
`tad_ppu`. Six register array elements of the PPU parameter buffer (192 bits
of shifts and 128 of their residues) are left out of those because the
simulator refuses a write to an element that is itself an array; the
campaign lists them in `build/upsets/refused.txt`. The run took 86 minutes
on 3 parallel jobs (2 of them for the register list) on a machine shared
with other runs, and a run of two jobs took 49 s on average. Of the 42
detected runs, 17 took a reset and 25 a resume. Their causes were TRANSPORT
(20), LOCKSTEP (17), RESIDUE (4) and ECC_UE (1). Bits are drawn evenly over
a unit's candidate bits, so wide registers (the skew data lines, the PPU
lane words) take most of the runs. Run 192 landed on the C line stride of
the `tad_cmd` descriptor check 253 cycles into the BF16 GEMM, as the silent
run of the earlier campaign did (bit 12 here, bit 3 there), and was
detected.

The Murphi models passed when re-run in this release (`make model`: 17,834
and 3,396 states). Their pass pipeline is a scaled timeline with no latency
parameter, so the eight-cycle stage did not change it.

## Known issues

- Single upsets: the campaign of the table (`make upsets`, 300 runs at seed
  1 on this release's tree) found no silent and no hung run. That is a
  sample of 300 of the 44,488 candidate bits, each flipped at one cycle,
  and bits in RAMs, SECDED code words and data words with a residue or
  check companion are not flipped. The campaign on the tree before this
  release's checks found one silent run, bit 3 of the C line stride held by
  the `tad_cmd` descriptor check flipped in a BF16 GEMM, which the parity
  over the descriptor check's results now ends with LOCKSTEP
  (`upset_bf16_check_c_line` and `check_c_line_upset` pass on the small
  build). In two detected runs of that campaign a checker assertion fired
  (the `tad_cmd` checker's `head_moves` after an upset of the ring head,
  the `tad_acc` checker's seed residue check after an upset of that
  residue), because those checkers assume no upset. The assertions under the upset unit are now off
  until the recovery reset, and in the 283 runs of this release's campaign
  that took no reset they stayed off to the end, second job included. The
  campaign and its reproducer tests run on the small build only.
- Layout: the whole small build (about 1.5 million cells) was not laid out,
  because the run ran out of memory here, so paths between units are timed
  only in synthesis. `make pnr` lays out units alone, which the
  requirements allow past 40,000 cells, and no reduced build of the whole
  block is kept, because the RTL takes no fewer than 16 channels
  (`syn/pnr/README.rst`). The lockstep copies, the residue alarm collector,
  the self-test and the reset synchronizer sit in `tad_top` outside every
  unit, so no layout places them. The large `tad_spm` meets hold only with a
  timing mode for each corner, by 8.8 ps at BC and 38.5 ps at WC (`make
  pnr-large-tad_spm`). With both corners in one mode the port clock had one
  latency for both, from the BC tree's earliest arrival to the WC tree's
  last early one, so the constraints asked a path from an input straight
  to an output for at least 294.5 ps at either corner. The grants took
  about 135 ps at BC, and their last gates also carry the address paths,
  so hold repair left them short by 152.6 ps at BC and 12.1 ps at WC at
  best (`make pnr-large-tad_spm` with the earlier settings). Each corner's
  mode asks such a path for at least 2.0 ps at BC and 76.4 ps at WC. The
  other units keep one mode for both corners and were not laid out with
  a mode for each. The large
  `tad_acc` and `tad_opf` and the small `tad_acc` (`make pnr-small-tad_acc`,
  +19.3 ps hold at BC) met both corners only with a
  second hold repair after the clock tree and a 25 ps hold margin, because
  the flow's repair stops at 20% new buffers, and the large `tad_ppu` with
  the margin alone (`syn/pnr/README.rst`). The small `tad_acc` had missed
  hold at BC by 41.4 ps with the flow's repair alone (`make
  pnr-small-tad_acc` with the earlier settings). Every unit
  of both builds was laid out from this release's RTL but the small
  `tad_csr`, whose RTL has not changed since its layout.
- The gate-level tests run on the synthesized netlist of the small build,
  not a routed one, and without the unit checkers, fault sites and upset
  sites, which name RTL hierarchy. The behavioural RAM models keep their read data across idle
  cycles, where the platform's models give X; eight tests also passed with
  models that behave like the platform's.
- The requirement that every normal floating-point result be within one ulp
  cannot hold when terms inside the alignment window cancel exactly; the
  specification states the condition and an example. The known test
  `mac_fp_cancel` (`make test`, targets `known-mac-fp_cancel-*`) checks the
  bound on that example and on the random stage vectors that meet the
  condition, and fails on each of them.
- Stage proofs: the proofs hold reset inactive and fix the format per
  task. The alarm tasks take rows whose carried residues are right, except
  for the one flipped bit of the incoming word in the `acc_word` tasks, and
  the residue fact of the significand products is proved by the exhaustive
  sweep only (`make formal`, `formal/README.rst`).
- The slot count bounds are proved for jobs that start with no read owed by
  the DMA (`make formal-ctrl`, sem_bounds). That a job which ends normally
  leaves no read owed is not proved, because it needs an invariant that ties
  the LOAD and COMPUTE walkers together, which is not written. The checker
  property `job_starts_clean` checks it in every top-level test
  (`formal/ctrl/README.rst`).
- The float path has checks on its significand products, on every FP32 word
  in flight and on the bypass flags passed between stages, but not on the
  element decode, exponent logic, alignment, addition, normalization and
  rounding of the stage, nor on the float activation and conversion in
  `tad_ppu`. A fault there gives a wrong result with no alarm.
- The stage's own residue check is taken at its s4 sum, so a fault in the
  output registers after it is caught only by the next stage's check of the
  incoming word (64 of the 67 fault-grade escapes). A stuck signedness bit of
  B fools the B check and the multipliers alike, and adder faults whose error
  is always a multiple of 3 escape mod 3. A fault on an integer multiplier's
  own input pin is missed on a row whose paired B element is a nonzero
  multiple of 3, and the A input parity misses an even number of wrong bits.
- The checks added in this release leave some single faults to chance
  (each named in the Safety mechanisms section of `doc/architecture.rst`):
  an even number of flipped bits among one reader's fields of a `tad_opf`
  queue entry, in the lane sideband, in one entry of the accumulator's row
  sideband line or in one parity group of the descriptor check's held
  results; the lane sideband inside `tad_ppu` after its check; a valid lost
  at the issue together with its sideband; an upset of the descriptor
  check's results before the check ends; and two upsets in one cycle that
  hit a `tad_cmd` job flag and its duplicate or the job state. The end
  ready flag of `tad_cmd` has no duplicate. None of the new checks is
  reached by the start-up self-test except the lane and weight bus
  parities.
- The accumulator address control has no lockstep. Its write enables are
  compared with a copy taken from the row sideband and every row is filled
  at start-up, so a lost or extra write is seen, but its row parity misses
  an even number of wrong write row bits when two rows swap their words.
  The address folded into the check bits misses about 1 in 128 random wrong
  scratchpad addresses and about 1 in 32 accumulator address differences of
  four bits or more.
- The element lanes leave some faults to chance: a stuck byte-select
  register, the multipliers' own input pins (a depthwise operand fault is
  missed when the weight is a nonzero multiple of 3), and a fault on `m` in
  an element-wise multiply, which the product check sees only when the seed
  is not a multiple of 3. On a seed with an uncorrectable ECC error the
  multiply's result check is skipped for that row (the job still ends with
  ECC_UE). The lane result now leaves a cycle before its own check, so a
  wrong result reaches the requantizer and the accumulator a cycle before
  its alarm.
- The self-test blinds the subtract, minimum and multiply predictions
  together (they share the result check), holds lane transport alarms for
  its whole run, drops a real lockstep mismatch that falls in its 10-cycle
  comparator step, overwrites 32 bytes of the scratchpad when software
  starts it, and after a time-out leaves the datapath state unknown until
  reset.
- An element-wise job issues two rows per output row (its A and B rows), so
  its output rate is half the row rate (`eltwise_util`). A failed in-place
  element-wise job must not be resumed (the specification says so); nothing
  in ERR_INFO tells software that output was already written.
- A lockstep pair cannot get back in step without a reset: after an upset
  that survives the abort, the comparator keeps firing and the engine
  becomes fatal.
- STATUS.FILLED follows the zero-fill, not the end of the start-up
  self-test, so a doorbell rung at FILLED waits for the self-test. conv_util
  rings it then, and its figure includes that wait.
- BF16 GEMM reaches 86.0% (no target is stated): a 16-bit output row needs
  two write-back grants, and most of the loss is waiting for output-buffer
  credit.
- Coverage: the whole small list ran on the small model of this release's
  RTL, seven of its tests on a model built from the later testbench, and
  every unit is above 90% line and branch (`dv/coverage/README.rst`).
  123 of the 124 cover point bins were hit. The no-grant bin of the
  scratchpad contention group comes only from `spm_contention_ecc`, whose
  Verilator run was stopped by mistake before it ended and whose second run
  had not ended when the session's runs were stopped, so the small build does
  not pass `make coverage` either. The large model was converted in 750 s, but its C++ compile
  ran beside the other runs of this release and was stopped unfinished, so
  the large build has no coverage figure and `make coverage` has not passed
  on both builds. Coverage cannot join CI under 60 minutes: the small list
  alone needs about 6 CPU hours and its model about half an hour to build,
  and the rest of CI takes about 52 minutes here.
- Mutants: m23 and m17 are waived, the two waivers the table allows. m17
  is equivalent in an engine without a fault, by the reasoning in
  `dv/mutants/waivers.tsv`, but its proof on a harness of `tad_acc` did not
  finish (`tools/README.rst`). m03 and m04 carry the nearest faults of the
  same kind on the lines that now do their old lines' jobs, not their old
  faults, whose lines are gone. The proofs of m104 and m105 rest on a
  harness that copies the lane valid pipe of `tad_ppu`, and that the copy
  matches the RTL was read, not proved. Their proofs on the whole small
  `tad_ppu` ended with no answer within the 1,800 s budget. The proofs of
  m92 and m94 rest on `tad_mac` taking the B residue only under its input
  valid, which was read from the RTL too, because the two modules meet only
  in `tad_top`, too large for one proof here. m99 is proved in `make
  mutants` on a harness that copies the sideband delay line of `tad_acc`,
  with the control bits free, and was also proved on the whole `tad_acc`
  outside CI. A proof on a unit takes no injected fault: a made-up mutant
  that inverts the valid of the s2 compare in `tad_safe_acc` also came out
  equivalent on the small `tad_acc`, because in a unit without faults the
  sideband and its parity always agree.
- Self-test end with a blinded DMA check: `selftest_dma_limit` fails on
  both builds and is listed known. The self-test ends 2,073 cycles after
  the `CTRL.SELFTEST` write on both builds, where the third design review
  (T5) gives 2,058 and the interface about 2,060. Both figures seem to
  leave out the eight cycles that the sequencer waits before the lockstep
  step.
- Full-rate depthwise pass length: `dwconv_short_pass` fails on both builds
  and is listed known. A pass of exactly the length that the interface
  gives (105 rows large, 89 small) still waits on its B half, 8 cycles
  (large) and 5 cycles (small) over a longer pass in a job of nine passes.
  A pass five rows shorter stalls, as the interface says (29 and 24
  cycles).
- Safety events in one cycle: `safety_order_residue_lockstep`,
  `safety_order_transport_lockstep`, `safety_order_ecc_lockstep` and
  `safety_order_ecc_transport` (`make test`) pass on both builds. They read
  ERR_INFO.OVERFLOW during the abort that the two events start, where it is
  clear, and do not read it after the job has ended, where the interface
  has it set by the job's own error end. Both ECC_UE kinds in one cycle and
  WATCHDOG against another event are not tested, because the testbench
  cannot place an accumulator read error or the watchdog expiry in a
  chosen cycle.
- `make faultgrade`, `make formal`, `make coverage`, `make upsets`,
  `make pnr`, `make eqcheck` and `make gls` run outside CI, and so does the
  cover task of `make formal-ctrl`, which takes several minutes.
