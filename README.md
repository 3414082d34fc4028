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
```

| Target | What it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on both builds |
| `elab` | Yosys elaboration of both builds, fails on a latch, combinational loop, undriven or multiply driven net |
| `test` | model-generated vectors, unit and top-level tests in Icarus and Verilator, bit for bit |
| `fer` | long FER run of the decoder testbench against the floating-point model |
| `mutants` | the committed mutant table applied one row at a time to a copy of the RTL |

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

| Figure | Target | Measured | Measured by |
|---|---|---|---|

## Known issues

| Item | Reason |
|---|---|
