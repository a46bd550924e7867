# Tadcaster-NPU

Tadcaster-NPU is the matrix engine of an automotive vision SoC: a
weight-stationary systolic array of eight dot-product-accumulate stages per
channel (32 channels, or 16 in the small build), with its own SECDED
scratchpad, DMA and command processor, and residue-checked arithmetic. It is
written in Verilog-2005 and tested with a SystemVerilog testbench and a
Python reference model.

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
              ^                     A words |  B words              |
              |                             v                       |
              |   +---------+        +-------+      +-------+  write-back
              +---|tad_array|------->|tad_acc|----->|tad_ppu|------+
                  +---------+        +-------+      +-------+
```

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design; `tad_large.f` and `tad_small.f` select the two builds, `include/` holds the shared localparams, `macros/` the behavioural models of the RAM macros |
| `dv/` | reference model, top-level testbench and tests, unit testbenches of `tad_spm`, `tad_dma`, `tad_mac` and `tad_opf`, assertion checkers, mutants |
| `doc/` | `interface.rst` (ports, registers, descriptors: what software and the SoC see), `architecture.rst` (the units), `design_review.rst` |
| `sw/` | `tad_regs.h`, the register and descriptor header, and its check against the RTL |
| `model/` | Murphi models of the slot semaphores and the pass pipeline |
| `formal/` | the proof that a fault-free integer stage never raises its residue alarm |
| `syn/` | timing constraints |
| `tools/` | the commands of the simulation, synthesis, layout and equivalence tools, with their versions (`tools/README.rst`) |

## Running

`make lint elab test mutants` is the test command; `.ci/run` installs what it needs
and runs it. `make model` runs the Murphi models (needs `rumur`), `make formal`
the stage proof (needs SymbiYosys) and `make synth` the synthesis of both
builds.

## Features that work

- GEMM, 2-D convolution (stride, padding with a pad value, dilation) and
  COPY jobs from a descriptor ring, with INT8 and INT4 operands of
  either signedness, INT8, INT4 or INT32 outputs, requantization with a
  per-channel bias, scale and shift, ReLU and clamp.
- Every operand resident in the scratchpad or in DRAM through staging slots,
  with loads, compute and stores overlapped by counting semaphores; B loaded
  once per job when it fits; K split into runs for long reductions.
- SECDED scratchpad with correction, write-back and error injection; SECDED
  accumulator buffer; mod-3 transport and arithmetic residue checks on the
  integer stage, the accumulator read-modify-write and the requantization
  multiply; alarms, error log, abort, halt, resume and skip, the abort
  watchdog and fatal state; performance and safety counters.

## Measured results

| figure | value | target | measured by |
|---|---|---|---|
| INT8 GEMM M=256, N=K=128, resident, large build | 91.8% MAC utilization, doorbell to interrupt | at least 90% | `make test` (gemm_resident_util) |
| INT8 convolution 28x28x32 to 64, 3x3, stride 1, tensors in DRAM at 150-cycle latency with random backpressure, large build | 77.1% | at least 75% | `make test` (conv_util) |
| safety logic share of standard-cell area | 11.8% large, 11.5% small | under 15% | `make synth` |
| worst setup slack at the slow corner, 2.5 ns | layout estimate -291 ps large (float product residue check in `tad_mac`), met small; raw netlist -382 ps large, -173 ps small, in the float rounding of `tad_mac` | no negative slack | `make synth` |

Mutants: 26 of the 30 rows in `dv/mutants/mutants.tsv` are killed by their
tests, two are waived as equivalent and two are known survivors (`make
mutants`). The Murphi models pass (`make model`), and so do the stage residue
proofs (`make formal`, k-induction at depth 10 over restricted operand sets,
stated in `formal/mac/tad_mac_residue.sby`).

## Known issues

- Floating-point formats are not built; descriptors that use them end with
  UNSUPPORTED. The stage rules and the error bound are specified.
- Depthwise convolution, element-wise jobs and the lockstep copies of the
  command processor and DMA control are not built.
- The start-up self-test reaches the integer and float stage, accumulator
  and PPU residue checkers and the DMA data FIFO checks. Its step for the
  lockstep comparators is not built, and their fired bits are left out of
  the pass.
- Timing at the slow corner is negative in the float stage of `tad_mac`:
  the layout estimate misses the clock by 291 ps on the large build, on the
  path from the format register through the significand multiplier to the
  product residue check, and the raw netlist by 382 ps (large) and 173 ps
  (small) in the float rounding. The raw slack moves by up to about 250 ps
  between synthesis runs. `make pnr` has not been run.
- A fault on the A broadcast wires after a stage column's register escapes
  the residue check when the paired B element is a nonzero multiple of 3
  (about 30% of such faults in the `tad_mac` testbench); a per-stage parity
  check that would close it is not built.
- `tad_opf_bload` computes its end-of-pass values a cycle early, which relies
  on them changing at most every second cycle; no assertion checks that yet.
- The requirement that every normal floating-point result be within one ulp
  cannot hold when terms inside the alignment window cancel exactly; the
  specification states the condition and the example. The known test
  `mac_fp_cancel` (`make test`, targets `known-mac-fp_cancel-*`) checks the
  bound on that example and on the random stage vectors that meet the
  condition, and fails on each of them.
- Not yet run: line and branch coverage, the stuck-at fault grading of the
  residue checkers (target 90%), formal proofs of the control properties, `make pnr`, equivalence checking of netlists and gate-level
  simulation.
- Mutants: two of the 30 rows (m02 in `tad_cmd_store`, m04 in `tad_dma_agen`)
  survive their tests and are equivalent by reasoning, but no proof has
  finished; they are listed in `dv/mutants/waivers.tsv` as known, beside the
  two waived equivalent rows.
- Faults in the operand, accumulator and write-back address control are not
  covered by any mechanism yet (lockstep of that logic is specified, not
  built). The address folded into the check bits covers the RAM address
  decoders and selects, but the accumulator fold has no wrong-row test yet.
- No top-level test places a safety event inside the 16-cycle window
  between a job's last write response and its completion; the nearest an
  injected error lands is four cycles before the response.
- In the fatal state, bursts already accepted on `m_axi` are not completed by
  an independent tracker (specified, not built).
