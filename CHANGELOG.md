# Changelog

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
