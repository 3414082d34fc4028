# Holyhead-BDM

Holyhead-BDM is a single-carrier MF-TDMA return-link burst demodulator and LDPC
decoder for a satellite hub receiver on IHP SG13G2. It takes 12-bit complex
baseband from the on-die channelizer at 80 Msps and handles 0.3125 to 20 Msym/s
with QPSK, 8PSK and 16APSK, chosen burst by burst from descriptors that the hub
scheduler posts ahead of every burst. The decoder is a 128-lane layered
offset-min-sum QC-LDPC decoder with three block lengths and four rates. The
whole block runs on one 80 MHz clock.

```
 s_axis ─► hhb_ctl ─► hhb_rsmp ─► hhb_tim ─► hhb_acq ─► hhb_trk ─► hhb_dil ─► hhb_ldpc ─► hhb_out ─► m_axis
 (80 Msps)  APB4,      CIC, FIR,   buffer,    UW corr,   derotate,  row-col    layered     AXI4-Stream,
            queue,     halfbands   Farrow,    estimates  PLL,       deinter-   min-sum     status per
            counter                MF, loop              demapper   leaver     (hub only)  burst
```

## Builds

| Build | File list | Contents |
|---|---|---|
| hub | `rtl/hhb_hub.f` | all eight units, decoded bits on `m_axis` |
| soft | `rtl/hhb_soft.f` | no decoder, packed 6-bit LLRs on `m_axis` |

Both builds have the same ports. `hhb_top` takes the parameter `BUILD` (1 hub,
0 soft). The specification is in `doc/` (reStructuredText), with ports,
registers, descriptor and stream formats in `doc/interface.rst`. The C register
header is `include/hhb_regs.h`.

## Running

Requirements: Verilator 5.052, Icarus Verilog 13, Yosys with `read_slang`,
slang, Python 3 with numpy, scipy and galois.

```
make lint elab test
make mutants MUTANT_UNITS=ldpc
```

| Target | What it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on both builds |
| `elab` | Yosys elaboration of both builds, fails on a latch, combinational loop, undriven or multiply driven net |
| `test` | model-generated vectors, unit and top-level tests in Icarus and Verilator, bit for bit |
| `fer` | long FER run of the decoder testbench against the floating-point model |
| `mutants` | the committed mutant table applied one row at a time to a copy of the RTL (`MUTANT_UNITS` selects the units) |
| `measure` | EVM and timing-loop BnTs of the bit-accurate model at three rates |
| `formal` | SymbiYosys proofs of the queue, the deinterleaver addressing and the decoder's completion bound |

## Features

Built and run at the top level today (see Measured results for what passes):

- APB4 register file with a 16-entry descriptor queue, 48-bit sample counter
  with sync, modular start and late detection, bursts that end by their own
  length, loop gain calculator with a delay-correction table, events, counters
  and interrupt, soft reset.
- Four-stage CIC (R 1 to 16, 28-bit registers), fine gain, droop FIR and two
  halfbands, with the outgoing burst finished on shadow state at a burst switch.
- 1,024-sample burst buffer with two-pass acquisition, cubic Farrow with fitted
  8-tap branches, 25-tap RRC matched filter, AGC on the detector input, Gardner
  detector and PI loop with an integral-only clamp.
- Differential unique-word correlator up to 128 symbols, fractional timing,
  Luise-Reggiannini frequency, phase, amplitude and SNR estimates.
- Derotator, pilot-aided decision-directed PLL, max-log demapper for QPSK, 8PSK
  and 16APSK with programmable ring ratio, exact symbol count with TRUNC fill.
- Row-column deinterleaver (1 to 8 columns per bit) into double-buffered SRAM.
- Layered offset-min-sum decoder on the project's own QC codes (rates 1/2, 2/3,
  3/4, 5/6; Z = 32, 64, 128), four 32-lane groups with two slots each, exact
  early stop, completion tracked only over started groups.
- AXI4-Stream output with tag in TUSER, a six-word status record per burst,
  soft-reset closing of an open burst with ABORT.

## Measured results

Figures from the runs of this revision. Each names the make target that
produced it. Targets are the requirements' figures.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Required Es/N0 at FER 1e-2, QPSK 1/2, Z = 128, RTL against floating-point model, 2,000 bursts per point | within 0.3 dB | 1.73 dB against 1.71 dB, 0.02 dB | `make fer` |
| Recovered-symbol EVM, no noise, 200 ppm, BnTs 0.005, bit-accurate model (worst of 4 bursts; 20, 2.5, 0.3125 Msym/s) | at or below -35 dB | 32 LSB rms input: -33.3, -35.6, -34.4 dB (means -35.2, -36.3, -36.1); 600 LSB rms: -33.6, -35.7, -34.6 dB (means -35.8, -36.5, -36.2) | `make measure` |
| Timing-loop BnTs, programmed 0.005, bit-accurate model (20, 2.5, 0.3125 Msym/s) | within 10 % | 0.00476, 0.00475, 0.00480 (-4.8 %, -5.0 %, -3.9 %) | `make measure` |
| Front-end chain ripple and alias rejection, every R and HB | contribution below -50 dB | worst -60.8 dB | `make test` (`check_frontend_response.py`) |
| Bit-exact top-level cases, unit benches, code checks | all pass | 22 top-level and decoder runs, 12 timing and acquisition unit-bench runs, code and response checks: all pass | `make test` |
| Proofs: queue order (k-induction), deinterleaver bijection (bounded, depth 14), decoder completion bound (k-induction) | pass | pass | `make formal` |
| Mutants of the decoder's rows | killed | 3 of 3 | `make mutants` |

The bit-accurate model matches the RTL bit for bit on every stream of the timing
and acquisition unit benches and of the top-level cases, so its EVM and BnTs
figures are those of the RTL for the same input. They were not measured on an
RTL simulation.

## Known issues

| Item | Reason |
|---|---|
| EVM target missed on the worst burst at 20 and 0.3125 Msym/s | Best figure -33.3 dB at BnTs 0.005 (means meet -35 dB). Gardner self-noise and the loop's settling after the replay set it; BnTs 0.003 was worse (-30.7 dB), so a prefiltered detector or a better replay preset is needed. |
| Default `TIM_LOOP` and `PLL_LOOP` BnTs of 0.01 | At 0.01 the timing loop gives about -33 dB EVM and the PLL slips cycles at Es/N0 1.5 dB; 0.005 is recommended and the reset value is not yet changed. |
| Fractional timing of unique words of 32 symbols or fewer | 0.025 symbol rms with no noise against 0.01, set by the word pattern; a data-aided estimator is not built. |
| Short unique words | Words of 8 symbols or fewer give false detections on random data at the default threshold of 0.5. |
| Icarus speed | Icarus runs the whole top level at about 100 cycles per second, so `make test` runs the short whole-chain case and the unit benches in Icarus and the longer top-level cases in Verilator only. The main path (`main_qpsk`, hub) passed once in Icarus outside CI with `python3 dv/tests/run.py --case main_qpsk --sim icarus --build hub --all-sims`, in about 15 minutes. |
| CI time | `.ci/run` took about 14 minutes on 8 cores on a clean clone, against the ten-minute aim. |
| Decoder throughput not measured by a make target | A scratch run gave 440, 1,024 and 2,004 cycles per codeword at Z = 32, 64 and 128 against 768, 1,536 and 3,072 available; no committed test measures it. |
| Top-level tests not built | soft reset and `rst_n` under traffic with an access in the first cycle after each, sync moving the counter past queued descriptors, 16APSK bursts 6 dB apart, minimum-guard slow and fast pairs, saturated input, Farrow ratio just below 2, random initial state. |
| Model gaps | The control model has no soft reset and no sync. |
| Mutants of units other than the decoder not in CI | Run once outside CI against `short_qpsk`: M03 to M06 killed; M01 (acq peak reset), M02 (gain divider select), M07 (16APSK demapper), M08 (queue-full status) and M09 (multiplier busy reset) survived and need new tests; the rest were not run. |
| Targets not built | `coverage`, `synth` and `pnr`. |
| Deinterleaver proof | Bounded at depth 14, which covers a whole codeword only at N = 24. |
| 8PSK rate 3/4 at 18 dB Es/N0 in `modcods` fails its codeword | The model and the RTL agree bit for bit, so this is a performance weakness of the 8PSK path, not yet analysed. |
| Area | The deinterleaver holds four double buffers (147,456 bits) so that every symbol writes in one cycle, and the correlator holds about 16,000 flops. |
