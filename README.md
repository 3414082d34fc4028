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
header is `include/hhb_regs.h`. Stores over 4,096 bits sit behind RAM wrappers
that build them from SG13G2 SRAM macros; the behavioral models of those macros
for simulation are in `dv/models`.

## Running

Requirements: Verilator 5.052, Icarus Verilog 13, Yosys with `read_slang`,
slang, SymbiYosys, Python 3 with numpy, scipy and galois. `make synth` also
needs OpenROAD and the IHP SG13G2 PDK in `$PDK_ROOT`.

```
make lint elab test coverage formal
make mutants
```

`.ci/run` installs what is missing and runs these two lines.

| Target | What it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on both builds |
| `elab` | Yosys elaboration of both builds, fails on a latch, combinational loop, undriven or multiply driven net |
| `test` | model-generated vectors, unit benches (timing, acquisition, deinterleaver, decoder) and top-level cases in Icarus and Verilator, bit for bit, with the EVM and BnTs of the RTL and a short FER check |
| `formal` | SymbiYosys proofs of the queue, the deinterleaver addressing and the decoder's completion bound |
| `mutants` | the committed mutant table applied one row at a time to a copy of the RTL, each row against its own test |
| `fer` | long FER run of the decoder testbench against the floating-point model |
| `measure` | EVM and timing-loop BnTs of the bit-accurate model at three rates |
| `coverage` | line and branch coverage of the RTL over the cases of `test`, and the test plan's cover points |
| `synth` | Yosys synthesis of the hub build for SG13G2 with the SRAM macros, timed with OpenSTA at 80 MHz |

## Features

- APB4 register file with a 16-entry descriptor queue, 48-bit sample counter
  with sync, modular start and late detection, bursts that end by their own
  length, loop gain calculator with a delay-correction table, events, counters
  and interrupt, soft reset.
- Four-stage CIC (R 1 to 16, 28-bit registers), fine gain, droop FIR and two
  halfbands, with the outgoing burst finished on shadow state at a burst switch.
- 1,024-sample burst buffer with two-pass acquisition, cubic Farrow with fitted
  8-tap branches, 25-tap RRC matched filter, AGC on the detector input, Gardner
  detector behind a five-tap prefilter, PI loop with an integral-only clamp.
- Differential unique-word correlator up to 128 symbols, fractional timing,
  Luise-Reggiannini frequency, phase, amplitude and SNR estimates.
- Derotator, pilot-aided decision-directed PLL, max-log demapper for QPSK, 8PSK
  and 16APSK with programmable ring ratio, exact symbol count with TRUNC fill.
- Row-column deinterleaver (1 to 8 columns per bit) into one double buffer of
  four 1P 256x48 macros, banked by column parity.
- Layered offset-min-sum decoder on the project's own QC codes (rates 1/2, 2/3,
  3/4, 5/6; Z = 32, 64, 128), four 32-lane groups with two slots each, message
  signs and minima in separate deep macros, posteriors in macros, exact early
  stop, completion tracked only over started groups.
- AXI4-Stream output with tag in TUSER, a six-word status record per burst,
  soft-reset closing of an open burst with ABORT.

## Measured results

Figures from the runs of this revision. Each names the make target that
produced it. Targets are the requirements' figures.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Recovered-symbol EVM, no noise, 200 ppm, timing loop BnTs 0.01, RTL, worst of 3 bursts (20, 2.5, 0.3125 Msym/s) | at or below -35 dB | -37.3, -40.3, -35.2 dB | `make test` (`measure_timing.py`) |
| Timing-loop BnTs, programmed 0.01, RTL (20, 2.5, 0.3125 Msym/s) | within 10 % | +5.4, +3.5, -4.0 % | `make test` (`measure_timing.py`) |
| Recovered-symbol EVM, same conditions, bit-accurate model, worst of 4 bursts | at or below -35 dB | -37.4, -38.6, -33.7 dB (means -38.7, -40.6, -37.9 dB) | `make measure` |
| Timing-loop BnTs, bit-accurate model | within 10 % | -5.5, -5.9, -4.4 % | `make measure` |
| Required Es/N0 at FER 1e-2, QPSK 1/2, Z = 128, RTL against floating-point model, 2,000 bursts per point | within 0.3 dB | 1.73 dB against 1.71 dB, 0.02 dB | `make fer` |
| The same at 200 bursts per point | within 0.3 dB | 1.75 dB against 1.68 dB | `make test` (`fer.py --bursts 200`) |
| Decoder cycles per codeword, 16APSK 5/6, every codeword at 16 iterations (Z = 32, 64, 128) | at most 768, 1,536, 3,072 | 538, 1,066, 2,075 | `make test` (`ldpc_rate56_*`) |
| Front-end chain ripple and alias rejection, every R and HB | contribution below -50 dB | worst -60.8 dB | `make test` (`check_frontend_response.py`) |
| Bit-exact cases, unit benches, code checks | all pass | 62 top-level, decoder-bench and code-check runs pass and 2 are known issues (`throughput`, `apsk_levels_evm`); 16 timing and acquisition and 4 deinterleaver unit-bench runs pass | `make test` |
| Proofs: queue order (k-induction), deinterleaver index walk (bounded, depth 52 at N = 24, 48, 96), decoder completion bound (k-induction) | pass | pass | `make formal` |
| Mutants, 30 rows | killed or proved equivalent, at most two waived | 25 killed, 3 proved equivalent, 2 waived | `make mutants` |
| Line and branch coverage of the RTL | 90 % | 87.4 % lines, 96.5 % branches, measured before the control, reset and storage changes of this revision | `make coverage` |

## Known issues

| Item | Reason |
|---|---|
| Burst buffer overflow on one-codeword bursts at 20 Msym/s (case `throughput`, known issue) | With a 128-symbol unique word at the 8-symbol guard, pass 2 reads 0.54 buffered samples per clock, waiting for the timing loop, while 0.83 are needed to clear the search backlog. A longer loop delay reaches the rate but fails the 0.3125 Msym/s EVM and BnTs targets (best -34.0 dB, -10.6 %), so a detector path with less latency is needed. |
| EVM target missed by one model burst at 0.3125 Msym/s | -33.7 dB on the worst of 4 bursts (`make measure`); the RTL's worst of 3 bursts meets it by 0.2 dB. The replay preset from a short unique word can be 0.04 symbol off, and the first data symbols keep that error until the loop closes; a data-aided preset is not built. |
| 16APSK EVM at 10 Msym/s (case `apsk_levels_evm`, known issue) | -29.6 dB on one burst against -35 dB. |
| Fractional timing of unique words of 32 symbols or fewer | 0.025 symbol rms with no noise against 0.01, set by the word pattern. |
| Short unique words | Words of 8 symbols or fewer give false detections on random data at the default threshold of 0.5. Words of 16 symbols at 12 dB Es/N0 leave a coarse frequency error above 0.004 cycles per symbol in about 5 % of bursts (model estimate, no make target). |
| PLL bandwidth | `PLL_LOOP` resets to BnTs 0.01, which pulls in clipped bursts and frequency steps; at Es/N0 1.5 dB QPSK slips cycles at 0.01 and fewer at 0.005. |
| `make synth` not completed in this revision | No cell, area or slack figures of the full hub build exist yet. Scratch runs per unit gave -0.15 ns (rsmp, an input path that is internal in the full design), -3.1 ns (ctl, a queue read pointer with 501 loads to the job data) and +2.6 ns (out) before placement. |
| Descriptor queue in flops | The queue holds 16 descriptors of 320 bits (5,120 bits) as flop arrays of 2,048 bits or less, because no masked 2P macro is shallower than 256 words. |
| Macro depth | The deinterleaver holds 49,152 bits for a 36,864-bit double buffer, and the output queue of `hhb_rsmp` and the unique-word buffer of `hhb_acq` use 256-word macros half empty, set by the macro shapes. The decoder's q buffers (64 x 288 per group) map onto 2P 256x32 macros with 48 of 256 words used, because the wrappers use masked shapes only; the unmasked 2P 64x32 would take about half the area. The correlator holds about 16,000 flops. |
| Coverage below target and not in CI | 87.4 % lines against 90 %: table entries of unused unique-word lengths and CIC ratios and saturation arms are not reached. The target takes about two hours on a loaded 8-core machine, most of it building the benches with coverage, so it is not part of `.ci/run`. |
| Mutants waived | M09 (busy flag after reset, ignored by both callers; its induction proof did not conclude) and M29 (OVF of a dropped sample, which no bit-exact case can hold). |
| Decoder bench resets | The decoder bench applies a soft reset only before the first transfer; a soft reset in mid-traffic is tested at the top level only. |
| Soft build coverage of the sweeps | The modcod sweeps run in the hub build; the soft build runs `carrier_offsets`, `trunc_burst` and the older top-level cases. |
| Icarus speed | Icarus runs the whole top level at a few hundred cycles per second, so `make test` runs `short_qpsk`, `ldpc_short`, `ldpc_soft_reset` and the unit benches in Icarus and the other cases in Verilator only. |
| Layout | `make pnr` is not built. |
