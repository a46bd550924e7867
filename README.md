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
| `dv/` | reference model (`model/tad_model.py`, with the float stage and conversions in `model/tad_fp.py`), top-level testbench and tests, unit testbenches of `tad_spm`, `tad_dma`, `tad_mac` and `tad_opf`, assertion checkers, mutants |
| `doc/` | `interface.rst` (ports, registers, descriptors: what software and the SoC see), `architecture.rst` (the units), `design_review.rst` |
| `sw/` | `tad_regs.h`, the register and descriptor header, and its check against the RTL |
| `model/` | Murphi models of the slot semaphores and the pass pipeline |
| `formal/` | proofs that a fault-free stage never raises its residue alarm (integer and float rows), and the harness of a mutant equivalence proof |
| `syn/` | timing constraints |
| `tools/` | the commands of the simulation, synthesis, layout and equivalence tools, with their versions (`tools/README.rst`) |

## Running

`make lint elab test mutants` is the test command; `.ci/run` installs what it
needs (Python packages numpy, ml-dtypes and softfloatpy in a venv) and runs it.
`make model` runs the Murphi models (needs `rumur`), `make formal` the stage
proofs (needs SymbiYosys), `make mutants-equiv` the equivalence proof of
mutant row m02 and `make synth` the synthesis of both builds.

## Features that work

- GEMM, 2-D convolution (stride, padding with a pad value, dilation),
  depthwise convolution, element-wise and COPY jobs from a descriptor ring.
- Depthwise convolution (INT8 x INT8 per channel into INT32, up to 32 taps,
  the geometry of a 2-D convolution) and element-wise add, subtract,
  multiply, maximum and minimum of two INT8 tensors with per-source zero
  points and scales, both in per-channel lanes of the post-processor, with
  their own residue checks, requantized to INT8, INT4 or INT32. Element-wise
  output may overwrite input A.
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
  parity check at its write port; mod-3 residue checks of the integer stage
  sum, every float significand product, the accumulator read-modify-write and
  the requantization multiply; transport residues on every word in flight and
  a parity check of each stage's A input; delayed lockstep copies of
  `tad_cmd`, `tad_dma_ctrl`, the A address generator, row issue control and B
  loader of `tad_opf` and the pixel address counters and write-back control
  of `tad_ppu`; residue checks of every element lane step; a burst tracker
  at `m_axi` that completes accepted bursts in the fatal state and reports
  when the engine can be reset alone; a start-up self-test that makes every
  residue checker and lockstep comparator fire; alarms, error log, abort,
  halt, resume and skip, the abort watchdog and fatal state; performance and
  safety counters.

## Measured results

| figure | value | target | measured by |
|---|---|---|---|
| INT8 GEMM M=256, N=K=128, resident, large build | 91.4% MAC utilization, doorbell to interrupt | at least 90% | `make test` (gemm_resident_util) |
| INT8 convolution 28x28x32 to 64, 3x3, stride 1, tensors in DRAM at 150-cycle latency with random backpressure, large build | 75.2% | at least 75% | `make test` (conv_util) |
| BF16 GEMM M=256, N=K=128, resident, large build (512 MACs per cycle is full rate) | 86.5% | none stated | `make test` (gemm_bf16_util) |
| resident 3x3 depthwise convolution, large build | 0.988 rows issued per busy cycle | none stated | `make test` (dwconv_util) |
| resident element-wise job of 384 pixels, large build | 0.811 rows issued and 0.406 output rows per busy cycle | none stated | `make test` (eltwise_util) |
| self-test length, from a CTRL.SELFTEST write to its interrupt | 650 cycles large, 588 small | none stated | `make test` (selftest) |
| safety logic share of standard-cell area | 14.93% small; 13.20% large, on the tree before the copy of the PPU pixel counters (289.7 um2 on the small build) was added | under 15% | `make synth` |
| worst raw setup slack at the slow corner, 2.5 ns | -144 ps small, -354 ps large (large on the tree before the pixel counter copy), both in the float stage; the layout estimate meets by 14 ps small and misses by 197 ps large | no negative slack | `make synth` |

Mutants: the table `dv/mutants/mutants.tsv` holds 30 rows, and the rows
are deliberate test bugs applied to a copy of the RTL (`make mutants`). Row
m23 is waived as equivalent, and m02 survives its test and is proved
equivalent by `make mutants-equiv` (outside CI). Rows m03, m04 and m17 left
the table when their lines were removed or rewritten, and m31, m32 and m33
were drawn to replace them. The other 28 rows are killed by their tests.

The Murphi models passed when last run (`make model`) and were not re-run in
this release. The stage residue proofs (`make formal`, k-induction at depth 10
over restricted operand sets, with tasks for integer, FP8 and 16-bit rows,
stated in `formal/mac/tad_mac_residue.sby`) run outside CI.

## Known issues

- Timing at 400 MHz is not met. After two attempts the raw netlist slack
  at the slow corner is still negative (see the table), almost all of it in
  the float stage: the normalize and sticky logic after the sum, the s4 sum
  and the fan-out of the registered format. On the large build `make
  synth-large` also shows a CSR counter increment (-112 ps), the element
  lanes' product partial sums (-84 ps, 14 endpoints) and the STORE address
  of the `tad_cmd` lockstep copy (-45 ps). The stage latency was kept at six
  cycles; a longer stage was not tried. `make pnr` has not been run.
- The requirement that every normal floating-point result be within one ulp
  cannot hold when terms inside the alignment window cancel exactly; the
  specification states the condition and an example. The known test
  `mac_fp_cancel` (`make test`, targets `known-mac-fp_cancel-*`) checks the
  bound on that example and on the random stage vectors that meet the
  condition, and fails on each of them.
- The float path has checks on its significand products and on every FP32
  word in flight, but not on the element decode, exponent logic, alignment,
  addition, normalization and rounding of the stage, nor on the float
  activation and conversion in `tad_ppu`. A fault there gives a wrong result
  with no alarm.
- The parity check at each stage's A input catches an odd number of wrong
  bits; in `tb_mac` two even-weight multi-bit faults changed a sum with no
  alarm. A fault on an integer multiplier's own input pin inside a stage is
  left to the residue check, which misses it when the paired B element is a
  nonzero multiple of 3.
- The safety share meets the target with little room (14.93% on the small
  build, `make synth-small`). It counts the residue, ECC, lockstep, burst
  tracker and self-test modules. Residue bits carried in the registers of
  other units (the transport residues beside the A FIFO, for example) and
  the residue prediction and checks written inline in the element lanes
  (`tad_ppu_elem`, `tad_ppu_weight`) are not counted. The large build was
  last synthesized before the pixel counter copy was added.
- The accumulator address control has no lockstep. Its row parity misses an even
  number of wrong write row bits, and its pass generation bit then catches
  the lost write only where the writing pass before it wrote the same row,
  and not when two rows swap their words. The
  address folded into the check bits misses about 1 in 128 random wrong
  scratchpad addresses and about 1 in 32 accumulator address differences of
  four bits or more.
- The element lanes leave some faults to chance: a stuck byte-select
  register, the multipliers' own input pins (a depthwise operand fault is
  missed when the weight is a nonzero multiple of 3), and a fault on `m` in
  an element-wise multiply, which the product check sees only when the seed
  is not a multiple of 3. The self-test reaches every lane's product and sum
  checks through one depthwise row and one element-wise maximum pair, but
  not the lane transport checks (row word, byte, weight, seed), the
  subtract, minimum and multiply predictions, or the maximum's difference
  check on its own.
- `eltwise_acc_ecc` is a listed known failure: a double-bit accumulator
  error in an element-wise job ends it with ECC_UE, as it should, but
  ALARM.RESIDUE is set as well, where an array job sets only ECC_UE.
- An element-wise job issues two rows per output row (its A and B rows), so
  its output rate is half the row rate: `eltwise_util` measures 0.81 rows
  and 0.41 output rows per busy cycle (`make test`). A failed in-place
  element-wise job must not be resumed (the specification says so); nothing
  in ERR_INFO tells software that output was already written.
- The command queue of `tad_opf`, the stage valids and B half selects after
  issue, the lane bus and the row address pipe between the pixel counters and
  the output buffer of `tad_ppu` are outside every lockstep copy.
- A lockstep pair cannot get back in step without a reset: after an upset
  that survives the abort, the comparator keeps firing and the engine
  becomes fatal. An upset of the `tad_cmd` job state during an abort drain
  can make the engine fatal. Upsets of that state were not tested in the
  cycle of a descriptor request, during an abort drain or in the cycle of a
  job report.
- The self-test drops a real lockstep mismatch that falls in its 10-cycle
  comparator step, overwrites 32 bytes of the scratchpad when software starts
  it, and after a time-out leaves the datapath state unknown until reset.
- BF16 GEMM reaches 86.5% (no target is stated): a 16-bit output row needs
  two write-back grants, and most of the loss is waiting for output-buffer
  credit.
- Not run: line and branch coverage, the stuck-at fault grading of the
  residue checkers with kyupy (target 90%), formal proofs of the control
  properties, `make pnr`, equivalence checking of netlists against the RTL
  and gate-level simulation. `make model` was not re-run in this release.
  `make formal` was last run before the lane and accumulator changes of
  this release, on stage RTL that has not changed since: five of its six
  tasks (slot_a, slot_b, corners, fp8, fp16) passed, and acc_word had not
  finished when the run was stopped after 30 minutes, so it counts as not
  passed.
