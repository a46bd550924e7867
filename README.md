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
the stage proof (needs SymbiYosys), `make mutants-equiv` the equivalence proof
of mutant row m02 and `make synth` the synthesis of both builds.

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
- Delayed lockstep copies of the command processor, the DMA control, the
  A address generator of the operand stager and the write-back control of
  the post-processor with a folded output compare,
  and a burst tracker at `m_axi` that checks the DMA's write framing and
  completes accepted bursts in the fatal state.

## Measured results

| figure | value | target | measured by |
|---|---|---|---|
| INT8 GEMM M=256, N=K=128, resident, large build | 91.8% MAC utilization, doorbell to interrupt | at least 90% | `make test` (gemm_resident_util) |
| INT8 convolution 28x28x32 to 64, 3x3, stride 1, tensors in DRAM at 150-cycle latency with random backpressure, large build | 77.9% | at least 75% | `make test` (conv_util) |
| safety logic share of standard-cell area | 13.2% large (with the burst tracker and the lockstep copies, before the write-back copy); small not measured since | under 15% | `make synth` |
| worst setup slack at the slow corner, 2.5 ns | met by the synthesis tool's layout estimate; raw netlist -27 ps large, -67 ps small, in `tad_cmd` descriptor checks | no negative slack | `make synth` |

Mutants: 25 of the 28 rows in `dv/mutants/mutants.tsv` are killed by their
tests and two are waived as equivalent (`make mutants`). Row m02 survives its
test and is proved equivalent (`make mutants-equiv`). Rows m03 and m04 left
the table when their lines were removed. The Murphi models pass (`make model`), and so do the stage residue
proofs (`make formal`, k-induction at depth 10 over restricted operand sets,
stated in `formal/mac/tad_mac_residue.sby`).

## Known issues

- Floating-point formats are not built; descriptors that use them end with
  UNSUPPORTED. The stage rules and the error bound are specified.
- Depthwise convolution and element-wise jobs are not built.
- The start-up self-test reaches the integer stage, accumulator and PPU
  residue checkers only. Its steps for the float stage, the DMA data FIFOs
  and the lockstep comparators are not built, and their fired bits are left
  out of the pass.
- Raw netlist timing at the slow corner is still negative on a few paths in
  the descriptor checks of `tad_cmd` and in the DMA (-27 ps large, -67 ps
  small), although the synthesis tool's layout estimate meets the clock. The
  raw slack moves by up to about 250 ps between synthesis runs. `make pnr`
  has not been run.
- A fault on the A broadcast wires after a stage column's register escapes
  the residue check when the paired B element is a nonzero multiple of 3
  (about 30% of such faults in the `tad_mac` testbench); a per-stage parity
  check that would close it is not built.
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
- Of the operand, accumulator and write-back address control only the A
  address generator of `tad_opf` and the output buffer and write-back queue
  of `tad_ppu` are under lockstep. The issue control and B loader of
  `tad_opf`, the pixel address counters of `tad_ppu` and the address control
  of `tad_acc` are not covered yet. A write-back address fault held into the
  abort makes the engine fatal, so `addr_fault_wb` fails at its retry. The address folded into the check bits covers the RAM address
  decoders and selects, but the accumulator fold has no wrong-row test yet.
- No top-level test places a safety event inside the 16-cycle window
  between a job's last write response and its completion; the nearest an
  injected error lands is four cycles before the response.
- The safety logic share of the small build was measured before the lockstep
  copies and the burst tracker were added.
- After a lockstep mismatch that leaves the command processor and its copy
  out of step (for example an upset that ends a job early), the comparator
  keeps firing until a reset, so the next job is aborted and the engine
  becomes fatal.
