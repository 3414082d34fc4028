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
slang, SymbiYosys, ccache, Python 3 with numpy, scipy and galois, and the IHP
SG13G2 PDK in `$PDK_ROOT` (`make elab` reads its SRAM libraries). `make synth`
also needs OpenROAD, and `make pnr` the OpenROAD flow scripts in `$FLOW_HOME`.

```
make lint elab test coverage formal
make mutants
```

`.ci/run` installs what is missing and runs these two lines. Restricted to two
cores (`taskset -c 0,1`) it took 57 min 43 s on a shared, loaded machine
(3,030 CPU seconds) before this revision's last merges, against a limit of 60
minutes. Job counts follow `nproc`.

| Target | What it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on both builds |
| `elab` | Yosys elaboration of both builds, fails on a latch, combinational loop, undriven or multiply driven net |
| `test` | generated tables against their generators, model-generated vectors, unit benches (timing, acquisition, deinterleaver), one case of every feature, corner case and cover point at the top level and on the decoder bench, bit for bit, the EVM and BnTs of the RTL, the decoder throughput cases and a short FER check |
| `regress` | every case in every build and simulator it lists, then coverage over those runs |
| `coverage` | line and branch coverage of the RTL over the cases of `test`, and the test plan's cover points |
| `formal` | SymbiYosys proofs of the queue, the deinterleaver addressing and the decoder's completion bound |
| `mutants` | the committed mutant table applied one row at a time to a copy of the RTL, each row against its own test |
| `measure` | EVM and BnTs of the bit-accurate model, the acquisition tables, the timing-loop BnTs grid on the RTL and the PLL bandwidth |
| `fer` | long FER run of the decoder testbench against the floating-point model |
| `synth` | Yosys synthesis of the hub build for SG13G2 with the SRAM macros, timed with OpenSTA at 80 MHz (`SYNTH_TOP=<unit>` for one unit) |
| `pnr` | OpenROAD flow of one hardened block (`BLOCK=<name>`), with KLayout DRC and the figures of the run |
| `gls` | the synthesized netlist of one block in place of its RTL in an existing bench, from unknown initial values |

## Features

- APB4 register file with a 16-entry descriptor queue held in one 2P SRAM
  macro (staging writes wait while a push is stored), 48-bit sample counter
  with sync, modular start and late detection, starts at least three samples
  apart, bursts that end by their own length, a unique-word threshold per
  descriptor (`UW_THR`, zero takes `UW_THRESHOLD`), one shared multiply-divide
  unit for the loop gains with delay-correction tables from the specified
  loops, events, counters and interrupt, soft reset.
- Four-stage CIC (R 1 to 16, 28-bit registers), fine gain, droop FIR and two
  halfbands with only their non-zero taps, the second halfband shared between I
  and Q, with the outgoing burst finished on shadow state at a burst switch.
- 1,024-sample burst buffer with two-pass acquisition, cubic Farrow with 8-tap
  branches fitted symmetric about the window centre and folded, 25-tap folded
  RRC matched filter, AGC on the detector input, Gardner detector behind a
  five-tap prefilter, AGC and detector arithmetic shared over two clocks per
  symbol, PI loop with an integral-only clamp, closing in 17 clocks so the
  replay keeps up with back-to-back bursts.
- Differential unique-word correlator up to 128 symbols with sums that grow tap
  by tap and a registered delay-line read, fractional timing,
  Luise-Reggiannini frequency, phase, amplitude and SNR estimates on four
  shared multipliers.
- Derotator, pilot-aided decision-directed PLL, max-log demapper for QPSK, 8PSK
  and 16APSK with programmable ring ratio, demapper and angle CORDIC shared
  over two clocks per symbol, exact symbol count with TRUNC fill.
- Row-column deinterleaver (1 to 8 columns per bit) into one double buffer of
  four 1P 256x48 macros, banked by column parity.
- Layered offset-min-sum decoder on the project's own QC codes (rates 1/2, 2/3,
  3/4, 5/6; Z = 32, 64, 128), four 32-lane groups (`hhb_ldpc_group`) with two
  slots each, message signs and minima in separate deep macros, posteriors and
  q buffers in macros, exact early stop, completion tracked only over started
  groups.
- Job records that carry on each link only the fields a later unit or the
  status record reads (376 bits out of `hhb_ctl`, 129 into the decoder).
- AXI4-Stream output with tag in TUSER, a six-word status record per burst,
  soft-reset closing of an open burst with ABORT.

## Measured results

Figures from the runs of this revision. Each names the make target that
produced it. Targets are the requirements' figures.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Recovered-symbol EVM, no noise, 200 ppm, timing loop BnTs 0.01, RTL, worst of 3 bursts (20, 2.5, 0.3125 Msym/s) | at or below -35 dB | -38.6, -40.3, -38.9 dB | `make test` (`measure_timing.py`) |
| Timing-loop BnTs, programmed 0.01, RTL (20, 2.5, 0.3125 Msym/s) | within 10 % | +5.2, +2.8, -2.3 % | `make test` (`measure_timing.py`) |
| Recovered-symbol EVM at the top level, QPSK, no noise, +/-200 ppm, seven rates from 0.3125 to 20 Msym/s, 14 bursts | at or below -35 dB | every burst passes | `make test` (`ver_evm_rates`) |
| Timing-loop BnTs at the top level, bursts paired over opposite clock steps (20, 2.5, 0.3125 Msym/s) | within 10 % | passes | `make test` (`ver_bnts_*`) |
| Recovered-symbol EVM, same conditions, bit-accurate model, worst of 4 bursts, 32 and 600 LSB rms | at or below -35 dB | -37.9, -38.3, -36.1 dB and -39.0, -38.7, -36.2 dB | `make measure` |
| Timing-loop BnTs, bit-accurate model | within 10 % | -4.5, -4.8, -4.0 % | `make measure` |
| Required Es/N0 at FER 1e-2, QPSK 1/2, Z = 128, RTL against floating-point model, 2,000 bursts per point | within 0.3 dB | 1.73 dB against 1.71 dB, 0.02 dB (measured before this revision; the decoder's only change since, the macro shape of its q buffers, leaves every decoder case bit exact) | `make fer` |
| The same at 200 bursts per point | within 0.3 dB | 1.75 dB against 1.68 dB | `make test` (`fer.py --bursts 200`) |
| Decoder cycles per codeword, 16APSK 5/6, every codeword at 16 iterations (Z = 32, 64, 128) | at most 768, 1,536, 3,072 | 538, 1,066, 2,075 | `make test` (`ldpc_rate56_*`) |
| Back-to-back one-codeword 16APSK bursts at 20 Msym/s, 128-symbol unique word, 8-symbol guard | no overflow | pass 2 at 699 interpolants in 791 clocks, buffer peak 390 of 1,024 samples (519 with a 64-symbol search window) | `make test` (`throughput`, `throughput_search64`) |
| Front-end chain ripple and alias rejection, every R and HB | contribution below -50 dB | worst -60.8 dB | `make test` (`check_frontend_response.py`) |
| Bit-exact cases, unit benches, code checks | all pass | 116 top-level, decoder-bench and code-check runs pass and 3 are known issues (`apb_wait_close_starts` in both builds, `ver_pll_step_8psk`); 17 timing and acquisition and 4 deinterleaver unit-bench runs pass | `make test` |
| Line and branch coverage of the RTL, both builds, each point once over instances and runs | 90 % | 99.5 % lines, 98.4 % branches, 16 waivers, every test-plan cover point hit | `make coverage` |
| Proofs: queue order (k-induction), deinterleaver index walk (bounded, depth 52 at N = 24, 48, 96), decoder completion bound (k-induction) | pass | pass | `make formal` |
| Mutants, 30 rows | killed or proved equivalent, at most two waived | 25 killed, 3 proved equivalent, 2 waived | `make mutants` |
| Setup slack of the full hub build, slow corner, 12.5 ns, before placement | no negative slack | +1.00 ns, 0 failing endpoints; 678,806 cells, 83,375 flops, 94 macros; 16.26 mm2 (macros 6.04 mm2) | `make synth` |
| Cells per unit (ctl, rsmp, tim, acq, trk, dil, ldpc, out) | reported | 29,599; 52,890; 151,451; 230,090; 70,907; 8,041; 131,883; 3,945 | `make synth` |

## Known issues

| Item | Reason |
|---|---|
| Fractional timing of unique words shorter than 48 symbols | 0.013 symbol rms at 32 symbols, 0.023 at 16 and 0.068 at 8 with no noise, against 0.01 (`make measure`, acquisition timing table). The correlation maximum of the sent waveform is itself more than 0.01 symbol off at 24 symbols or fewer. A bias table per word is not built. |
| Short unique words | At `UW_THRESHOLD` 0.5, bursts without a word are reported found in 45 % of cases at 16 symbols and 100 % at 8, because one threshold register serves every length. At 12 dB Es/N0, 16-symbol words leave 2.5 % of bursts above 0.004 cycles per symbol of coarse frequency error, and 5 % slip the PLL at BnTs 0.01 (`make measure`, acquisition tables). |
| 8PSK frequency step (case `ver_pll_step_8psk`, known issue) | 8PSK rate 3/4 at 18 dB loses its codeword after a step of 0.002 cycles per symbol at the reset PLL BnTs of 0.01, because the peak phase error of the step response (about 19 degrees) comes close to the decision boundary. QPSK at Es/N0 1.5 dB slips cycles at 0.01 and fewer at 0.005. |
| Timing correction table | The table that corrects the timing-loop gains for the loop delay is computed from a simpler loop than the specified one. At the reset setting (BnTs 0.01, damping 0.707) the measured BnTs is within target; at BnTs 0.02 the bandwidth is 5 to 9 % high, and at damping 0.5 and BnTs 0.02 34 to 42 % (loop-model figures, no make target). |
| Timing chapter wording | Four statements of the timing chapter are not exact enough to predict from: the order of the integral update in the PI stage, the end-of-burst rule's last detector output, an approximate end-of-burst delay, and the symbol at which a correction's move is centred. The bit-accurate model defines them. |
| Starts two samples apart (case `apb_wait_close_starts`, known issue) | The model takes every offered job, while `hhb_rsmp` refuses a start two cycles after another, so the design reports LATE where the model starts the burst. |
| Queue load latency | Entries behind the head are read from a 32-bit macro one word per cycle, so chained late pops delay each later descriptor by 10 cycles per load, and one pushed ahead of the counter can still be popped late (`Control`, section Storage). |
| Gains after `rst_n` at top level | `ctl_gains_after_reset` pushes right after a soft reset only, because the top-level harness cannot push right after `rst_n`. The reset gains are checked after `rst_n` by an assertion in every Verilator case. |
| AGC bandwidth | The AGC delay correction holds the bandwidth within 3 % up to AGC BnTs 0.03 in the generator's loop model. No make target measures it, and the supported AGC range ends at 0.03. |
| `make synth` before placement | Timed with an ideal clock and no wires, without hold, fast corner or reset timing. The worst path (+1.00 ns) runs from the correlator's delay-line macro through an adder chain to its sum registers and is the first to check after layout. The macro list is in the synthesis chapter. |
| Macro depth | The deinterleaver holds 49,152 bits for a 36,864-bit double buffer, and the output queue of `hhb_rsmp` and the unique-word buffer of `hhb_acq` use 256-word macros half empty, set by the macro shapes. The correlator holds about 16,000 flops. |
| Coverage points not reached | 10 lines and 21 branches, mostly saturation arms (event counters at 2^32, loop integrators, estimator limits) and rare handshakes, and 13 checker cover properties with no hit (`make coverage`). |
| Mutants waived | M09 (busy flag after reset, ignored by both callers; its induction proof did not conclude) and M29 (OVF of a dropped sample, which no bit-exact case can hold). |
| Soft build coverage of the sweeps | The modcod sweeps run in the hub build; the soft build runs the `ver_*` cases, `carrier_offsets`, `trunc_burst` and the older top-level cases. |
| Icarus speed | Icarus runs the whole top level at a few hundred cycles per second, so `make test` runs `short_qpsk`, `apb_wait_push`, `ldpc_short`, `ldpc_soft_reset`, the decoder reset cases while loading and at the output, and the unit benches in Icarus, and the other cases in Verilator only. |
| CI time | `.ci/run` takes about 45 minutes on 8 cores against the half-hour aim; `make test` alone took 22 minutes at `JOBS=6`, most of it the Verilator top-level cases. |
| Layout | `make pnr` is not built. |
