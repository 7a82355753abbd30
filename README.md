# kathakali-fel

kathakali-fel is a radiation-tolerant front-end link concentrator. It packs up
to 32 front-end byte streams into an uplink of 288-bit frames, each carrying 26
scrambled payload bytes under two byte-interleaved RS(17,13) codes, or 18
under two RS(17,9) codes in the run-time FEC8 mode. It also terminates a
72-bit downlink that carries fast commands, slow control and user bits. The
whole block runs on one 360 MHz clock, with the 40 MHz frame rate as a
one-in-nine enable. Every flop on the data path is triplicated in a voted cell
with write-back or held as a (72,64) SEC-DED codeword, so a single upset never
changes a frame or a fast command, and a double-bit error in any SEC-DED word
is marked to the back end instead of being passed on. The only other flops are
the three-copy synchronizers of the reset and of `clk_mon_i`, whose outputs
are voted, and the datapath of the uplink check unit, a self-test receiver off
the data path, whose control and counters are voted.

This is release 1.5 of the block, which adds the configuration broadcast to
release 1.4 (the clock-phase monitor), release 1.3 (per-channel zero
suppression), release 1.2 (the uplink check unit) and release 1.1 (the
run-time FEC8 mode), so every item of the later work in the requirements is
built. Its version is the value of the `VERSION` register given in the
specification (`0x0105`).

```
 fe_valid_i, fe_data_i --> kk_ch_ingest x N --words--> kk_buf_mgr (4 banks,
                             | commit, bypass            | reads   SEC-DED,
                             v                           v         scrub)
               kk_rd_sched (round-robin, --> kk_rd_stage (64-word ring,
                 priority)                     8 bursts)
               (both in kk_readout)              | ready records
                                                 v
 kk_sc_agent --replies, status-------------> kk_up_framer (records, PRBS,
   | register bus                              loopback, code announcement)
   v                                             | 26 or 18         ^
 kk_regfile (voted, shadow and active)           | bytes a frame    kk_up_code
                                                 v
                                           kk_up_encoder (scrambler,
                                             2 x RS(17,13) or RS(17,9),
                                             interleave, header, gearbox)
                                                 | words, payload
                                                 |--> up_data_o
                                                 v
                       up_loop_i ----------> kk_up_check (frame finder, RS
                                             decoder, descrambler, compare,
                                             PRBS, counters)

 dl_data_i --> kk_dl_aligner (3 voted cores) --> kk_dl_decoder (RS(8,6),
                                                   descrambler)
      .--------------------------------------------------'
      |--> slow-control word --> kk_sc_agent
      |--> fast command --> kk_fc_timing --> fc_o, bcnt_o
      '--> user bits --> dl_user_o

 kk_regfile (buffer, mask, control) --> kk_fe_bcast (framing, CRC-8,
                                          launch cycle) <-- bcnt_o
                                          '--> fe_cfg_o, one line per front end

 clk_mon_i --> kk_sync_tmr (three synchronizers, voted) --> kk_clk_mon
                 (edge histogram, faults, edge and downlink-offset phases,
                 alarm) <-- aligner offset

 kk_seu_monitor: disagreement counters, watchdog
 kk_reset_tmr: one reset net per copy
 kk_frame_timer: voted one-in-nine frame enable to every unit
```

## Features

- Up to 32 channels of length-prefixed packets with CRC-16, idle hunt with a
  pseudo-random skip, roll-back of bad packets, and drop of packets that do not
  fit in the channel's circular region (512 B to 4 KiB).
- A voted register stage on the front-end inputs ahead of the ingest logic.
- Per-channel zero suppression. A channel with its suppress bit set removes a
  good packet whose payload after its first KEEP bytes (0 to 3, one register
  for all channels) is all zero or, for KEEP of 1 to 3, commits it as a packet
  of length KEEP holding those bytes, so the back end keeps its event count.
  Every suppressed packet is counted in `SUPPRESSED`.
- Four single-port banks with SEC-DED and a background scrubber.
- A readout scheduler after the DMA channel model of the TMS320F2837xD DMA
  register guide, with burst size, transfer count, wrap region, shadow and
  active configuration, overflow flag, round-robin with fill bursts, and a
  priority channel for slow-control replies and status that preempts at
  record boundaries.
- A staging engine whose capacity is counted in words, a ring of 64 SEC-DED
  words shared by up to eight held bursts, so that small bursts keep the link
  full.
- A record stream with start offsets for resynchronization after a lost frame,
  markers for dropped data and resets, and idle fill. After a damaged staging
  record the channel's next record with a packet start carries its offset, so
  the back end loses only the packets with a byte in the damaged record.
- Double-bit errors marked wherever they occur. Bank words cut their burst
  with a marker, staging ring words mark their record damaged and follow it
  with a marker, and the ingest's open and roll-back words and the
  priority-queue entries are written back poisoned, so that the reader sees
  the error.
- Uplink scrambler x^58 + x^39 + 1 and two interleaved RS(17,13) codes (any
  burst of up to 25 bits is corrected).
- A run-time FEC8 mode selected by `UP_CODE`, with two interleaved RS(17,9)
  codes of eight parity bytes each and 18 payload bytes a frame (any burst of
  up to 57 bits is corrected) and a second header `0xF990`. A code change
  takes effect exactly at a frame announced 16 frames ahead by a priority
  message, and the status message carries the current code and any pending
  change. The record stream, scrambler and PRBS generator run on across a
  change. The priority queue holds six messages.
- Downlink aligner with three voted cores over all 72 bit offsets, RS(8,6)
  decoder, self-synchronizing descrambler, fixed fast-command latency, voted
  bunch counter, and slow control with sequence numbers, CRC-8, duplicate
  suppression and replay.
- An uplink check unit that decodes either the block's own uplink words or the
  serializer's loopback on `up_loop_i`. It finds the frame over the nine word
  phases, takes the code from the encoder or from the headers, decodes both
  codewords of every frame in either code (t = 2 or 4) with an inversionless
  Berlekamp-Massey solver, a Chien search and Forney's formula, descrambles,
  compares with the frame builder's payload, checks PRBS-31, injects errors on
  the internal source and keeps eight saturating counters, all at a fixed
  latency of 54 cycles. Its datapath is not triplicated, because it never
  reaches the uplink, and an upset there changes the counts of at most two
  frames.
- A clock-phase monitor on `clk_mon_i`, the front ends' 40 MHz clock, taken in
  through `kk_sync_tmr` (three two-flop synchronizers with a registered vote,
  three cycles of delay). It fills a nine-bin histogram of the frame cycle of
  each rising edge over windows of 2^W frames (W from 0 to 15), judges faults
  on the spacing of successive edges, and tracks the edge cycle and the
  downlink aligner's locked bit offset against programmed references, each
  with its range, change count and alarm window. The alarm is flag bit 5 of
  the status message. `clk_mon_i` is the block's only asynchronous input
  besides `rst_ni`, so the constraints bound its route to the three first
  flops by a maximum delay.
- A configuration broadcast to the front ends on `fe_cfg_o`, one line per
  front end, idle high. A message of 1 to 32 bytes from a buffer in the voted
  register file is framed as a length byte, the bytes and a CRC-8, each byte
  with a start bit, eight data bits MSB first and a stop bit, at one bit a
  frame (32 bytes take 340 frames, 8.5 us). The lines change only in a
  programmed launch cycle of the frame, which software sets from the clock
  edge measured by the clock-phase monitor. A message goes out at once or at
  a bunch count, on the lines of a channel mask, up to 16 times with ten idle
  frames between sends. Writes to the broadcast registers while it is busy
  are refused with reply status `0x02` and counted, and an abort bit or an
  uplink core reset ends a message at a launch cycle. Its state and lines are
  voted cells.
- PRBS and loopback payloads, a downlink PRBS check that restarts after every
  unchecked frame, per-unit upset counters that also count every corrected
  SEC-DED register word, an alarm with specified timing, and a watchdog.

The block is specified in the kathakali-fel interface specification, in
`doc/`, and software sees it through the C register header
`sw/kk_fel_regs.h`.

## Building and testing

The test command is:

```
make test
```

It runs every unit testbench and the top-level test list. `make test
TEST=aligner_slip SEED=5` runs one test, and `make test TEST=seu_campaign
UPSETS=5000` runs the upset campaign. Tests run in the team simulator unless
`SIM=verilator` is given. A test that forces upsets and is run by name uses
Verilator unless `SIM` is given, and the list run leaves those tests to `make
coverage`. Other targets are `make lint` (Verilator and slang on every shipped
build, and a check that the upset site list matches the RTL), `make
upset-sites` (regenerates that list), `make elab` (the synthesis tool's
elaboration check), `make coverage`, `make formal`, `make formal-long` (with
the proofs that take longer than a CI task allows), `make mutants`, `make
model` (protocol models), `make synth` and `make pnr`. The tools behind each
step, their versions and their own commands are in `tools/`.

The model is driven as in these examples:

```
python3 model/fel.py vectors --frames 20000 --ber 1e-3 --slip 37 --seed 5 \
  --out build/vec
python3 model/fel.py decode build/up.hex
python3 model/fel.py sc write 0x0104 0x0003 --seq 12
```

Python needs galois, reedsolo and numpy (`requirements.txt`). CI (`.ci/run`)
runs `make formal` and `make mutants` beside `make lint`, the model's own
tests, `make test`, `make elab` and `make coverage`, with parallelism taken
from the cores found. In CI the team simulator runs every top-level test but
those that force upsets, on all five builds, and `make coverage` runs the unit
testbenches and the default build's tests, upset tests included, in
Verilator, with `clkmon_window_max` as the one test of another build that it
keeps for its cover point. On clean clones of the final design of release 1.5
with an empty home folder, `.ci/run` passed in 17 minutes on eight cores and
in 55 minutes on two (`taskset -c 0,1`, beside other work on the remaining
six). The CI time section of Verification gives each step.

## Measured results

Each figure names the make target that measured it, at seed 1 unless stated,
and the release it was measured on. Release 1.5 means its final design, on
which each test was run again in the team simulator unless Verilator is named.
A row of an earlier release was not read again, although its test passes on
release 1.5 (see Known issues).

| Target | Required | Measured | Measured by | Release |
|---|---|---|---|---|
| Lock from any offset | 10 frames | 8.11 frames worst over all 72 offsets | `make test TEST=dl_aligner` | 1.5 |
| Lock at the top level, with output latency | 10 frames | 9.6 frames | `make test TEST=e2e_one_channel` | 1.5 |
| Relock after a bit slip | 20 frames | 10.11 frames worst over slips of 1 to 71 bits (10.22 in Verilator, 10.33 at seed 2) | `make test TEST=dl_aligner` | 1.5 |
| Relock at the top level | 20 frames | 10.4 frames (`aligner_slip`), 12.2 (`fc_relock`) | `make test TEST=aligner_slip`, `TEST=fc_relock` | 1.5 |
| No unlock at BER 1e-3, top level | 0 in 200,000 frames | 0 in 200,000 frames, in Verilator | `make test TEST=ber SIM=verilator` | 1.5 |
| No unlock at BER 1e-3, aligner alone | 0 in 200,000 frames | 0 in 200,000 frames | `make test TEST=dl_aligner` | 1.5 |
| Fast-command latency across relocks | identical over 100 | identical over 104 (spread 0) | `make test TEST=fc_relock` | 1.5 |
| Channel data, all backlogged, status at default | 97% | 97.58% | `make test TEST=efficiency` | 1.5 |
| Channel data at 32-byte bursts | no idle fill | 91.11%, no idle fill (header bound 91.43%) | `make test TEST=burst32` | 1.5 |
| Channel data at 64-byte bursts | no idle fill | 95.33%, no idle fill (header bound 95.52%) | `make test TEST=burst64` | 1.5 |
| Channel data in FEC8, all backlogged, status at default | 97% | 97.57% over 2,499 FEC8 frames | `make test TEST=fec8_efficiency` | 1.5 |
| Bursts corrected in FEC8 | 57 bits | 126 bursts of up to 57 bits corrected, a 65-bit burst reported uncorrectable as the model predicts | `make test TEST=fec8_capture_burst` | 1.5 |
| Code changes | exactly at the announced frame | 20 switches taken at their announced frames (13 in `fec8_second_write`), 54 header bursts of 5 to 16 bits costing one count each | `make test TEST=fec8_second_write`, `fec8_switch`, `fec8_switch_resets`, `fec8_header_burst` | 1.5 |
| Replies across an uplink core reset in FEC8 | none lost | 13 of 13 at 24 channels, queue reaching five entries (also at 32 channels on release 1.1) | `make test TEST=fec8_core_reset_sc`, `fec8_core_reset_sc_large` | 1.5, 1.1 |
| Replies across back-to-back uplink core resets | each sent or counted in `SC_LOST` | ten core resets five frames apart, queue at six entries, 4 of 16 replies and 1 of 4 status messages lost and `SC_LOST` read as 5, the rest sent in order | `make test TEST=core_reset_run_sc` and its three variants | 1.5 |
| Upsets without a changed frame or fast command | 5,000 | 5,500 upsets in 5,000 events at each of seeds 1 to 3 over all 2,139 sites, under every feature's traffic at once, every frame, fast command, alarm change, configuration line, receiver byte and monitor read as predicted | `make test TEST=seu_campaign UPSETS=5000 SEED=1` to `3` | 1.5 |
| Double-bit errors never passed on silently | every SEC-DED word | bank, ring, ingest and priority-queue words each marked as specified | `make test TEST=ded`, `ded_ring`, `ded_ingest`, `ded_prio` | 1.5 |
| Packets lost to a damaged staging record | those with a byte in it | exactly those: at seed 1, 1.0 packets (at most 189 bytes) per damaged record at 128-byte bursts and 1.4 (at most 2) at 32-byte bursts; 1.0 to 3.0 packets (at most 253 bytes) at seeds 1 to 3 on release 1.1 | `make test TEST=ded_ring`, `ded_ring_burst32` and two more variants | 1.5, 1.1 |
| Check unit decoding | bounded distance, t = 2 or 4 | every single-symbol error, 2,000 frames a code within t and 2,000 beyond, every counter and status field compared in every cycle with an independent reference | `make test TEST=up_check` | 1.5 |
| Check unit latency | fixed | 54 cycles from word 0 to the counters, in both codes and on both sources | `make test TEST=up_check` | 1.5 |
| Check unit lock on the loopback source | within four frames of the first of four exact headers | locked in cycle t1 + 28, proved unbounded | `make formal` (`up_find:lock`) | 1.5 |
| Zero suppression at the top level | frames and counters as predicted, event count kept | every frame and counter read as the model predicts, KEEP 0 to 3, 24 and 32 channels, FEC8, resets in mid-packet | `make test TEST=suppress_mix` and five more | 1.5 |
| Channel data with suppression on every channel | 97% | 97.53% | `make test TEST=efficiency_suppress` | 1.5 |
| Upsets with suppression on | every frame unchanged | 600 upsets in 3,000 frames, every frame as predicted | `make test TEST=seu_suppress` | 1.5 |
| Commit step of a good packet | L + 1, KEEP + 1 or 0 | proved unbounded at 8 channels and 512-byte regions | `make formal` (`ingest:pointer`, `ingest:bytes`) | 1.5 |
| Check unit at the top level | uplink frames unchanged, counters as predicted | every frame and counter as predicted on both sources, with injection, latencies of 0 to 20 words and a dropped word | `make test TEST=check_internal` and four more | 1.5 |
| Clock-phase monitor at the top level | reads, flags and counts by the specification's rules | every frame, monitor read and clock-alarm flag as predicted, in both simulators | `make test TEST=clkmon_dither` and six more | 1.5 |
| Edge position from the histograms | none given | 274 ps worst error over nine phases at W = 6 | `make test TEST=clkmon_dither` | 1.5 |
| Largest window, 32,768 frames, 8-channel build | runs in CI | 27 to 42 s in the team simulator (22 to 26 s of simulation), 79 to 96 s in Verilator after a build of about 130 s, on a loaded machine | `make test TEST=clkmon_window_max` | 1.4 |
| Upsets with the monitor running | every frame and monitor read unchanged | 660 upsets in 600 events over 3,000 frames, 21 of them in the monitor's cells (`SEU_CLKMON` read as 21), every frame, fast command, alarm change and monitor read as predicted, in Verilator | `make test TEST=clkmon_seu` | 1.5 |
| Broadcast received at the front ends | every byte and CRC decoded | four receivers with skews of 0 to 1,200 ps at four clock phases, every byte and CRC decoded | `make test TEST=bcast_phases` | 1.5 |
| Broadcast launch cycles | each of 0 to 8 | errors only where the model predicts line changes inside a receiver's window | `make test TEST=bcast_launch` | 1.5 |
| Broadcast start at a bunch count | first bit in that bunch crossing | sampled while `bcnt_o` shows the count at two downlink offsets, counts of 3564 and 4095 refused | `make test TEST=bcast_start`, `bcast_start_offset` | 1.5 |
| Broadcast lines | as the specification's rules give | every line compared with the model in every cycle of every top-level test | `make test TEST=bcast_start`, `bcast_resets`, `bcast_large` | 1.5 |
| Upsets under every feature's traffic, in CI | every line and frame unchanged | 600 upsets in 1,600 frames of the campaign's traffic, every line, receiver byte and frame as predicted | `make test TEST=seu_campaign_short` | 1.5 |
| Line and branch coverage | 90% | 99.4% of lines, 99.8% of branches, 64 of 64 cover points | `make coverage` | 1.5 |
| Planted faults | 30, at most two waived | 72 faults: 66 killed, 1 waived (m09), 5 proved equivalent, no survivor | `make mutants` | 1.5 |
| CI time | 75 minutes on two cores, about half an hour on eight | 56 minutes on two cores, 13 minutes on eight | `.ci/run` on a clean clone | 1.5 |
| Clock at the slow corner, full size before layout | 360 MHz | +204.7 ps worst setup slack with an ideal clock, +92 ps with the estimated clock tree and wires (333,729 cells) | `make pnr` | 1.5 |
| Clock at both corners after layout | 360 MHz | every unit laid out alone meets setup and hold, worst +72.0 ps setup and +1.8 ps hold | `make pnr` | 1.5 |
| Netlist from unknown state | one top-level test, every control output known after reset | `ded_short` passes, every output known in 2,702 of 2,702 cycles | `make pnr` | 1.5 |

`make pnr` synthesizes the full default build, proves the netlist equal to
the RTL and runs `ded_short` on the netlist from unknown register values, with
two bank words given double-bit errors through the macro model. The block is
past 40,000 cells, so each unit is laid out alone from one flow configuration
(`syn/config.mk`) and one constraints file (`syn/constraints.sdc`), every unit
at the default size. The units are the frame timer, one channel ingest, the
buffer manager with its eight bank macros, the readout, the code schedule, the
frame builder, the encoder, the check unit, the aligner, the decoder, the
fast-command unit, the slow-control agent, the register file (with its
broadcast and channel register blocks), the upset monitor, the clock-phase
monitor and the configuration broadcast. Each routed netlist is proved equal
to its RTL, and `syn/check_reports.py` fails the run on a missing report or
section, negative slack at either corner of a unit's layout, negative slack of
the full-size synthesis with an ideal clock or estimated, a port without both
delays, an unrouted net, a router violation or a failed gate-level run. `make
synth` fails on the same full-size slacks.

Every port of a unit laid out alone takes the block's port budgets, so a unit
that meets timing alone does not ensure the paths to its neighbours. Those
paths and the top level's own logic are timed for setup only in the full-size
synthesis, before layout and at the slow corner, with +204.7 ps of worst slack
with an ideal clock and +92 ps estimated (`make pnr`). Known issues gives what
remains untimed and why.

The table gives the layout of each unit at 360 MHz, measured by one run of the
whole `make pnr` on the final design of release 1.5, with slack in ps at the
slow and fast corners. Cells exclude fill, decap and tap cells, and area
includes macros. Every unit has every net routed, no router violation and
both delays on every port.

| Unit | Cells | Area (µm²) | Setup slow | Setup fast | Hold slow | Hold fast |
|---|---|---|---|---|---|---|
| kk_frame_timer | 66 | 9 | 1466.9 | 1696.1 | 21.4 | 14.6 |
| kk_ch_ingest | 6376 | 949 | 638.5 | 970.4 | 9.6 | 13.5 |
| kk_buf_mgr | 25942 | 30036 | 72.0 | 582.7 | 67.0 | 18.4 |
| kk_readout | 91751 | 13091 | 466.8 | 778.0 | 59.8 | 14.7 |
| kk_up_code | 631 | 91 | 1339.3 | 1627.4 | 12.8 | 13.1 |
| kk_up_framer | 8389 | 1232 | 598.3 | 834.3 | 17.4 | 12.0 |
| kk_up_encoder | 9999 | 1628 | 962.7 | 1452.5 | 30.9 | 15.6 |
| kk_up_check | 31827 | 4644 | 719.9 | 901.5 | 35.8 | 6.2 |
| kk_dl_aligner | 11212 | 1489 | 716.0 | 1330.8 | 46.7 | 19.4 |
| kk_dl_decoder | 2608 | 398 | 899.2 | 1413.4 | 9.4 | 19.5 |
| kk_fc_timing | 1247 | 187 | 1204.0 | 1571.0 | 1.8 | 11.7 |
| kk_sc_agent | 6697 | 1013 | 142.6 | 609.5 | 12.7 | 13.3 |
| kk_regfile | 49262 | 7243 | 505.6 | 790.4 | 59.9 | 25.3 |
| kk_seu_monitor | 327 | 48 | 894.7 | 981.5 | 6.2 | 7.1 |
| kk_clk_mon | 7855 | 1167 | 385.8 | 423.0 | 21.4 | 10.9 |
| kk_fe_bcast | 1796 | 241 | 1214.9 | 1569.5 | 2.2 | 14.6 |

That run passed in 735 s with three layouts of two threads at a time
(`CORES=6`) on eight cores shared with proofs. Its full-size synthesis gave
333,729 cells, 65,270 registers and 711 voted cells with every copy kept,
+204.7 ps worst setup slack with an ideal clock and +92 ps estimated, and its
netlist was proved equal to the RTL.
Every unit's routed netlist was proved equal to its RTL, and `ded_short`
passed on the netlist from unknown register values with every output known in
2,702 of 2,702 cycles and 8,694 checks passed.

Verification describes how each figure was measured, and Known issues lists
what is missing.
