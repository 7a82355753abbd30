Verification
============

The block is verified against one transaction-level reference model,
``model/fel.py``, written from the specification without the RTL. The model
generates the downlink stimulus and the front-end packet streams, and predicts
every uplink frame, every fast command with its cycle, every change of the
downlink lock and of ``seu_alarm_o``, and every slow-control reply. A directed
SystemVerilog testbench drives the top from the model's vectors and compares
every output cycle by cycle. The hardest units also have testbenches of their
own, and the protocols were model-checked. Formal proofs cover the voted
cells, the Reed-Solomon encoder, the aligner, the readout, the ingest, the
check unit's frame finder and decoding core, the clock-phase monitor and the
configuration broadcast. The properties of the aligner, readout and encoder
proofs also run as SVA bind files in their unit tests, and those of the
broadcast in every top-level test.

Reference model
---------------

The model simulates at the level that the specification fixes: the ingest byte
by byte, the scheduler, the staging ring and queue and record choice at frame
enables, the encoder bit-exactly, the downlink receiver per offset and frame,
and slow control per word. Its own tests (``python3 -m pytest -q model``)
check it against worked cases from the specification: the CRC check values,
Reed-Solomon parity computed by both reedsolo and galois, zero syndromes, the
scrambler round trip, the downlink header's distance property, record headers,
grant-rule cases, ring admission and wrap, a cut inside the ring, a channel
reset with queued bursts, the PRBS recurrences, the alarm rule of the upset
monitor and decoding of a model-built uplink stream. The start flag after a
damaged record is checked on directed records (a record without a packet start
leaves the channel flag-due, a cut record is judged on its cut length, an
already flagged record ends the flag-due state, ``since_flag`` and
``pkt_left`` are unchanged, and a channel reset, an uplink core reset and a new
model clear the state) and on ring runs, where the decoded stream loses exactly
the packets with a byte in the damaged record. The same ring runs without the
forced flag must fail that check.

The model predicts the PRBS and loopback payloads, the downlink PRBS check,
``SCHED_STATUS``, the bank error counters, ``seu_alarm_o``, ``SEU_STATUS`` and
the ``SEU_*`` counters, and the outcome of double-bit flips of bank, ring,
ingest and priority-queue words. A read whose value the specification leaves
open, or a flip whose outcome depends on a cycle the model does not follow
(see the known issues), raises an error, so a test cannot rely on it by
mistake. ``fel.py decode`` follows the back-end rules of the specification: it
holds the packets of a data record until the record after it shows them whole,
discards them on a damaged-record or core-reset marker, and reports the
packets it still holds at the end. After a bank, channel-reset or core-reset
marker it takes the channel's next data as a packet start, and after a
damaged-record marker it skips the channel's data up to its next start flag.
It reports per channel the packets delivered, the packets discarded and the
bytes skipped.

The check unit's model, ``model/fel_check.py``, takes the uplink words, the
payloads with their codes, the loopback words and the register writes in cycle
order, and answers a read of a check register in any cycle from the rules of
the specification. It decodes each frame with reedsolo and keeps a result only
if it is a codeword within t symbols of the received word, and otherwise
searches every set of up to t positions, so a library that miscorrects beyond t
cannot lead it astray. Its tests (``model/test_fel_check.py``) work every rule
of the unit through by hand: the activity window, injection once and in every
frame, descrambler and PRBS validity after a gap, the lock at each phase and
its bound, the near and neither classes, the unlock and its lock loss, the code
rule at every damaged-header case, saturation and clears, and the status
fields. On release 1.2, a fuzz run of the decoder against an oracle that solves
the syndrome equations directly agreed on every word, and nineteen planted
faults in the model were each caught by these tests. Neither was kept as a
test.

``fel.py losses`` compares the packets lost in captured frames with a
prediction that the model writes with the vectors (``losses.json``). The
prediction is made from the committed packet streams alone. A packet is lost
if it has a byte in a damaged record (of its cut length for a cut record) or
in the bytes dropped by a cut. The packets lost in the frames are the
committed packets that the decoder does not deliver, matched in stream order.
Each channel is compared up to the start of its last data record in the
frames, because every record before it is then followed by another one. The
check fails if the two sets differ, if the decoded stream has an error, if no
damaged record was measured, or if a cut or damaged record lies past the
compared packets.

Top-level testbench
-------------------

``dv/tb/tb_top.sv`` reads the model's vectors with ``$readmemh``. Its
bus-functional models are the front-end channels, the serializer sink (which
compares every uplink frame and writes the captured frames for ``fel.py
decode``), a deserializer source with slips and bit errors, monitors of the
fast commands, user bits and lock, a bunch-counter checker written from the
specification's rule, and an action player that flips bits in the banks, the
staging ring, the ingest's open and roll-back words and the priority-queue
entries, and holds the record-boundary input of the upset monitor's watchdog
low for a given number of cycles. A cycle watchdog ends a hung run. The run
starts from a random initial state.

An upset test runs the testbench twice. The first pass draws the schedule from
the seed and writes the cycle, unit, site, bit, copy, voter group, pair flag
and synchronizer stage of every upset. The model reads it and predicts
``seu_alarm_o`` in every cycle, the alarm flag of every status message,
``SEU_STATUS`` and the ``SEU_*`` counters. The second pass checks that its own
draw matches the file, forces each upset into one copy of one voted flop for
one cycle under full traffic, and compares every uplink frame, fast command and
change of ``seu_alarm_o`` with the model. The sites are the voted flops and the
reset synchronizer flops of the design as synthesized, listed in
``dv/tb/tb_upset_sites.svh``. ``+UPSET_UNIT=n`` keeps the draw, partners
included, to the sites of disagreement unit n, and such a plan passes over the
unit's sites in a new order each time instead of drawing by width. ``make
upset-sites`` regenerates that list from the RTL, and ``make lint`` fails if
the committed list differs. A test without upsets that names ``+ALARM_CHECK=1``
has every change of ``seu_alarm_o`` compared with the model in the same way.

The top-level tests are listed in ``dv/tests/tests.tsv``. ``make test`` runs
the unit tests and every test marked for CI, except that the team simulator
leaves out the tests that force upsets (see CI time). ``make test TEST=name
SEED=n`` runs one, and a test that forces upsets then runs in Verilator unless
``SIM`` is given. The CI list covers the five shipped builds (default, 8
channels with 512 B, 32 channels with 4 KiB, 13 channels with 2 KiB, and the
thresholds build). Besides the directed cases of the requirements it holds
``burst32``, ``burst64`` and ``efficiency`` with their share targets,
``ded_burst32``, ``core_reset_burst32`` and ``channel_reset_queued`` for the
staging ring, ``up_mode`` (records, PRBS and loopback switched by slow control
in mid-traffic, every frame compared), ``dl_prbs`` and ``dl_prbs_gap``
(``DL_PRBS`` read back exactly, with gaps in the checked stream),
``sched_status``, ``sbe``, ``status_wrap`` (263 status messages),
``seu_campaign_short`` (the upset campaign in 1,600 frames, see Upset
campaign) and
``seu_counters`` (``SEU_*`` counters read after upsets).

``prio_reset_shadow`` and ``prio_reset_shadow_large`` write a new burst size
and transfer count to channel 0 while it is in a transfer of 12 bursts of 16
bytes, then a priority reset that ends the transfer at the enable where the
channel's staged burst completes. The transfer started at that enable must use
the new values, which are also read back from ``BURST_ACTIVE`` and
``COUNT_ACTIVE``, first with channel 0 alone and then with the last channel
eligible as well, so that the round-robin restart at channel 0 is seen.

The double-bit tests cover every kind of SEC-DED word. ``ded`` and its variants
on the other builds put double-bit errors into bank words before their bursts
are granted, and ``ded_short`` does the same in 300 frames for the netlist.
``ded_ring`` flips two bits of staging ring words under backlogged traffic: two
records are damaged (one through word 1 at its load, one in a check bit), one
record is both damaged and cut by a bank error and gets one ``0x04`` marker
with the cut's count, a flip of a cut word after the record's last byte gives
only the ``0x01`` marker, a flip of the word after a burst's last word gives no
marker, and a single flip is corrected (``SEU_STAGE`` is read at the end).
``ded_ring_burst32`` does the same at 32-byte bursts with five damaged records,
each chosen so that its channel's next record with a packet start would not
carry the start flag without the damage, so that the forced flag shows in the
frames. ``ded_ring_small`` and ``ded_ring_burst32_small`` repeat them on 8
channels. These four tests also decode the captured frames and check with
``fel.py losses`` that the back end loses exactly the packets with a byte in a
damaged record or in the bytes dropped by a cut, and they print the packets and
bytes lost for each cut or damaged record. ``ded_ring_core_reset`` has an
uplink core reset before the marker of a damaged record, which is then dropped.
``ded_ingest`` flips two bits of open words on four channels (one between
words, which the next byte cleans, and one with syndrome ``0x03``, which is not
counted), one poisoned word that cuts two bursts, a poisoned roll-back word
copied by a bad packet, and single flips read back in ``SEU_INGEST``.
``ded_prio`` flips two bits of all four priority-queue entries while two
replies and a status message wait in a PRBS pause, so that all three are sent
as damaged messages, and single flips are read back in ``SEU_SC`` with
``SC_LOST`` unchanged.

``channel_reset_commit`` writes each channel reset one cycle before its
clearing enable T' and ends a packet on the empty channel in one of the cycles
T' - 4 to T' + 1, so that the marker must count the packets committed by t_w
although only the one at T' - 4 is visible. It also covers a packet removed and
one shortened by zero suppression in t_w, and a second reset whose bytes are
added to a marker still pending in a PRBS pause. ``channel_reset_commit_random``
resets eight channels 236 times in 1,600 frames of random events, and these
tests and their ``_large`` variants check with ``fel.py accounts`` that every
channel-reset marker matches the model and that the committed bytes of each
channel equal the bytes of its data records plus the counts of its markers.

Upset campaign
--------------

The upset campaign forces its upsets while every feature of the block carries
traffic, so that an upset in any unit's cells meets the unit at work. Its
scenario, ``seu_campaign``, is built from the single-feature upset scenarios
(``seu_alarm``, ``bcast_seu``, ``clkmon_seu``, ``seu_suppress``, ``fec8_seu``
and ``check_seu``) and keeps their checks. The traffic runs from the end of
the settings, about frame 150, to the end of the run:

* every channel backlogged, every third channel (0, 3, 6 and so on) sending
  empty events among its packets with zero suppression on at KEEP 1;
* fast commands, an L1A in one downlink frame in ten and BC0 once an orbit;
* a status message every 64 frames and two alarm clears, one with its access
  in the cycle of a disagreement;
* a request every 40 frames, each answered on the priority channel: reads of
  ``ID``, ``VERSION`` and ``BUILD``, writes of a channel's ``BURST_SHADOW``
  and their read-back, and reads of ``CHECK_CORRECTED``, ``CLKMON_EDGE_PHASE``
  and ``BCAST_STATUS``;
* a 16-byte message on every configuration line, sent twice by each start,
  with starts at once and at a bunch count in turn, each followed by a write
  of ``BCAST_LAUNCH`` that is refused while the unit is busy;
* the clock-phase monitor measuring the edge and the downlink offset at W = 4,
  with ``clk_mon_i`` dithering from cycle 8 to cycle 0 of the next frame;
* the check unit decoding the loopback source at a latency of seven words,
  with one symbol error every 100 frames for it to correct and count;
* code switches to FEC8 and back to the standard code, every 1,000 frames.

The broadcast unit is busy in 84% of the cycles of ``seu_campaign``, from
frame 155 to frame 8,755, and the short run's three starts cover 70% of its
cycles. At the end the
check unit's status and counters, every register of the clock-phase monitor,
``BCAST_SENT``, ``BCAST_REFUSED``, ``SEU_CHECK``, ``SEU_CLKMON`` and
``SEU_BCAST`` are read. One event in ten is still a pair in two voter groups.

Every uplink frame, fast command, bunch count, lock change, configuration line
and change of ``seu_alarm_o`` is compared with the model. The run also
decodes the captured frames (``+DECODE_CHECK=clean``), compares every
clock-phase read and clock-alarm flag (``+CLKMON_CHECK=1``) and the bytes
that eight front-end receivers, with skews of 0 to 900 ps, find on their
lines (``+BCAST_CHECK=1``). Before it writes the vectors the scenario stops
unless every start sent whole, a start at a bunch count having its first bit
sampled while ``bcnt_o`` shows that count, every refused write was answered
``0x02``, the code switched to FEC8 and back, the check unit counted nothing
but the corrected symbols, the monitor counted no fault and raised no alarm,
at least 100 packets were suppressed and both alarm clears landed as placed.
In a short run no status message may follow a disagreement that a request can
meet exactly. The second clear then meets another disagreement, and only the
comparison of ``seu_alarm_o`` shows that the alarm stays set.

.. list-table::
   :header-rows: 1

   * - Test
     - Frames
     - Upset events
     - Starts, switches
     - In CI
   * - ``seu_campaign``
     - 9,000
     - 5,000 with ``UPSETS=5000``
     - 20, 8
     - no
   * - ``seu_campaign_short``
     - 1,600
     - 600
     - 3, 2
     - yes

The final design of release 1.5 gave these results with ``make test
TEST=seu_campaign UPSETS=5000 SEED=n`` in Verilator (the runs took 165 to
187 s each after a build of 334 s, beside other work). Each seed hit all 2,139
sites of the upset list.

.. list-table::
   :header-rows: 1

   * - Seed
     - Events
     - Upsets
     - Pairs
     - Synchronizer upsets
     - Frames
     - Checks passed
     - Result
   * - 1
     - 5,000
     - 5,500
     - 500
     - 7
     - 8,999
     - 260,996
     - pass
   * - 2
     - 5,000
     - 5,500
     - 500
     - 6
     - 8,999
     - 260,997
     - pass
   * - 3
     - 5,000
     - 5,500
     - 500
     - 6
     - 8,999
     - 260,996
     - pass

The upsets of each seed fell on the units as follows.

.. list-table::
   :header-rows: 1

   * - Unit
     - Seed 1
     - Seed 2
     - Seed 3
   * - 0 ingest
     - 1,928
     - 1,959
     - 1,941
   * - 1 buffer
     - 217
     - 208
     - 194
   * - 2 scheduler
     - 673
     - 680
     - 677
   * - 3 staging
     - 395
     - 393
     - 368
   * - 4 frame builder
     - 156
     - 129
     - 143
   * - 5 encoder
     - 134
     - 164
     - 171
   * - 6 aligner
     - 110
     - 116
     - 126
   * - 7 decoder
     - 56
     - 56
     - 50
   * - 8 fast command
     - 39
     - 30
     - 33
   * - 9 slow control
     - 48
     - 58
     - 51
   * - 10 register file
     - 1,308
     - 1,298
     - 1,281
   * - 11 monitor and reset tree
     - 22
     - 25
     - 19
   * - 12 check unit
     - 180
     - 162
     - 193
   * - 13 clock-phase monitor
     - 193
     - 179
     - 204
   * - 14 configuration broadcast
     - 41
     - 43
     - 49

``seu_campaign_short`` took the traffic of ``seu_alarm`` in 3,000 frames
before. The full traffic costs more simulation per frame, so the short run was
cut to 1,600 frames with the same 600 upsets. The table gives the processor
time of the test's own steps at seed 1 with ``JOBS=2``, the model's vectors
shared between the two simulators.

.. list-table::
   :header-rows: 1

   * - ``seu_campaign_short``
     - Team simulator (s)
     - Verilator (s)
   * - before, 3,000 frames
     - 27 (draw 2, simulation 25)
     - 22 (model 2, simulation 20)
   * - now, 1,600 frames
     - 31 (draw 2, simulation 26, checks 3)
     - 22 (model 3, simulation 16, checks 3)

Run-time code in the model
--------------------------

The model follows the code schedule of the specification at every frame enable:
the frame number, the switch of a pending change, the load of ``UP_MODE`` (held
while a change is pending), and the comparison of the requested code with the
code in force, which sets a change pending only in record mode and never while
another is pending. The announcement is available from the enable after the one
that loaded it, record selection takes it first, and it is stamped with the
frame number of its payload. A change whose announcement was not chosen by
payload F - 8 is a model error, because the specification leaves no way for it
to happen. ``SC_LOST`` counts only priority messages dropped on a full queue.
Payloads hold 26 or 18 bytes by the code of their enable, in record, PRBS and
loopback modes alike, and the PRBS generator and the scrambler run on across a
change. The status message carries the code flags and the switch frame (seven
bytes), the priority queue holds six messages, and ``VERSION`` read ``0x0101``
in release 1.1. An uplink core reset, a channel reset and a priority reset
leave the schedule as it is. A read of ``UP_CODE`` or ``UP_SWITCH`` whose
register access is in the cycle of enable n returns the state after enable n -
1.

A scenario writes ``UP_CODE`` with ``run.write_code(frame, code)``, which
places an ordinary slow-control write in the downlink frames from the frame
given. ``fel.py vectors --fec 8`` runs a scenario in FEC8 from reset: the run
puts a write of ``UP_CODE`` = 1 into downlink frame 20, ahead of the
scenario's own requests, so FEC8 is in force from its switch frame and the
frames before it use the standard code (uplink frames 43 on are FEC8 in most
runs). Because the write travels in ``dl.hex`` like any request, the top-level
testbench reproduces it with the RTL from reset. The default, ``--fec 4``, adds
no request. The summary lists the switches, the announcements sent and the
enables at which the mode was held.

``fel.py decode`` applies the receiver rules: it starts in the standard code,
follows every announcement found in the records it has parsed, and falls back
on four consecutive frames with the other code's exact header. The fallback
decodes again every frame after the last one with the exact header of its
scheduled code, withdrawing the records and header errors of those frames.
Each codeword is decoded by galois and by reedsolo with the code's own bound
(two symbols in the standard code, four in FEC8), and a correction that the
two do not agree on counts as uncorrectable.

.. list-table::
   :header-rows: 1

   * - Report field
     - Contents
   * - ``header_errors``, ``corrected``, ``uncorrectable``
     - totals over both codes, headers judged against the scheduled code
   * - ``codes``
     - frames, header errors, corrected and uncorrectable codewords per code
   * - ``code_changes``
     - uplink frame, code and source (``announcement`` or ``fallback``) of
       every change of the schedule
   * - ``announcements``
     - uplink frame in which each announcement begins, its code, F and S
   * - ``decoder_disagreements``
     - codewords that galois and reedsolo decoded differently
   * - ``records``, ``packets``, ``markers``, ``messages``, ``data_bytes``
     - the record stream recovered, as in the standard code

The model's tests check the FEC8 generator against the specification's
coefficients and a codeword against both libraries, the header distance
table, frames of mixed codes against a bit-serial scrambler, the schedule
steps (a write back to the old code acted on 1 to 16 frames after the first,
a write of the pending code, the mode held while a change is pending, no
change outside record mode, the frame-number wrap, and an unsent announcement
as a model error), the announcement ahead of core-reset markers and queued
replies, a change pending across priority and channel resets, PRBS and
loopback in FEC8, and the code registers in the cycle of an enable. Decoding
of ``fec8_switch`` is checked with header bursts of 5, 9 and 16 bits around
every switch, payload bursts of 26 to 57 bits in FEC8 frames (no record
lost), bursts of 65 and 33 bits that exceed each code (reported
uncorrectable), and a missed announcement recovered from the headers, also
with a burst on the header of the switch frame. Six standard-code runs of up
to 1,000 frames, before the first status message, give the same ``up.hex``
and ``dl.hex`` as the model of release 1.0. Only the status message, whose
length the specification changed, differs. ``sc_roundtrip`` compares equal
once its status messages are cut to five bytes. With these tests, ``python3
-m pytest -q model`` ran 146 tests in 36 s on release 1.1.

Top-level tests of the FEC8 code
--------------------------------

The FEC8 tests of ``dv/tests/tests.tsv`` compare every uplink frame with the
model like the other top-level tests. Where a test names a decode check
(``+DECODE_CHECK``), ``dv/tests/run.py`` then decodes the captured ``up.hex``
with the model's receiver and fails the test if the check fails. The ``clean``
check requires no header error, no corrected or uncorrectable codeword and no
stream error, a code change by announcement at exactly the uplink frame after
each switch of the model and at no other frame, and the same packets, markers
and messages as the decode of the model's own frames. ``+SHARE_CODE=fec8``
restricts the channel-data share to the FEC8 frames from ``SHARE_FROM`` on.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus and checks
   * - ``fec8_efficiency``
     - ``efficiency`` in FEC8 from reset for 3,000 frames, all channels
       backlogged at burst 128. The share over the FEC8 frames from frame 500
       must be at least 97%. Clean decode.
   * - ``fec8_switch``
     - All channels backlogged. Four switches in both directions, a record
       spanning a switch, a reply preempting a ready burst in the first
       payload of the third and fourth switches, a write back to the old code
       before the second switch (a second announced change 16 frames after
       it), a write of the pending code, and ``UP_MODE`` written to PRBS and
       back while a change is pending (no PRBS frame). ``UP_CODE`` and
       ``UP_SWITCH`` are read while changes are pending. Clean decode.
   * - ``fec8_second_write``
     - Writes back to the old code acted on 5, 8, 11, 15 and 16 frames after
       the first change, and 9 frames after a change from FEC8, under
       backlogged traffic: 13 switches, each announced. Clean decode.
   * - ``fec8_switch_resets``
     - Uplink core resets and priority resets while changes to either code
       are pending, a core reset right behind a code write (the announcement
       goes ahead of its markers), a channel reset while pending. Clean
       decode.
   * - ``fec8_mode_hold``
     - PRBS written while a change is pending loads at its switch. A code
       write in PRBS mode waits for record mode, and PRBS then loopback
       written while that change is pending leave record mode until the
       switch, where loopback loads.
   * - ``fec8_prbs``, ``fec8_loopback``
     - PRBS or loopback payloads of 18 bytes switched by slow control in FEC8,
       with replies waiting in the pause.
   * - ``fec8_sc_roundtrip``
     - ``sc_roundtrip`` in FEC8 from reset, every reply in FEC8 frames. Clean
       decode.
   * - ``fec8_header_burst``
     - The frames of ``fec8_switch``, with bursts of 5 to 16 bits added to the
       headers of every seventh FEC8 frame and of the five frames around each
       switch. The decode must count one header error a burst and give the
       codes, code changes and records of the clean decode.
   * - ``fec8_capture_burst``
     - ``all_channels`` in FEC8 for 800 frames. Bursts of 1 to 57 bits (every
       fourth of exactly 57) in the codewords of every sixth FEC8 frame must
       all be corrected with the records unchanged. A 65-bit burst from byte 4
       of the codewords must be reported by the decode of the captured frames
       exactly as by the decode of the model's frames with the same burst,
       with at least one uncorrectable codeword.
   * - ``fec8_core_reset_sc``, ``fec8_core_reset_sc_large``
     - A read, an uplink core reset and eight more reads, each five frames
       after the one before, in FEC8 with the status interval at 64 and every
       channel backlogged, on the default and the 32-channel build. The model
       moves the requests a frame at a time until five messages wait in the
       queue at once, and fails the run if a reply is lost. ``SC_LOST`` is
       read. Clean decode.
   * - ``core_reset_run_sc``, ``core_reset_run_sc_large``,
       ``fec8_core_reset_run_sc``, ``fec8_core_reset_run_sc_large``
     - A read and ten uplink core resets, each five frames after the one
       before, with every channel backlogged and the status interval at 64,
       in the standard code and in FEC8, on the default and the 32-channel
       build. Each core reset after the first must find markers of the one
       before pending, the queue must reach six messages and lose at least
       one. Every reply and status message must be either decoded from the
       model's frames, in queue order, or dropped and counted. The last core
       reset is sent again once the queue has drained and must be answered
       with the stored reply and no further core reset. At least one core
       reset must meet a core-reset marker whose reason byte is still to be
       sent, and the model moves the run a frame at a time until one does.
       The decode of the model's frames must hold one marker with reason
       ``0x00`` on the channel of each such marker and no other. ``SC_LOST``,
       ``SC_DUPLICATE`` and ``ID`` are read after the run. Clean decode.
   * - ``fec8_seu``
     - 600 upsets over 3,000 frames of backlogged traffic and a register read
       every 150 frames, in FEC8 from
       reset, with five more switches, every frame unchanged. Clean decode.

A write back to the old code cannot be acted on fewer than five frames after
the first write, because two slow-control requests are at least 45 cycles
apart. The offsets of 1 to 16 frames are covered by the model's tests of the
schedule.

On release 1.1, each decode check was run with the model's own ``up.hex``
standing for the captured one, at seed 1, and passed: the share of
``fec8_efficiency`` is 97.57% over 2,499 FEC8 frames, ``fec8_header_burst``
counts 54 header errors for 54 bursts, and in ``fec8_capture_burst`` 126 bursts
of up to 57 bits give 240 corrected codewords and none uncorrectable, while the
65-bit burst gives one uncorrectable codeword in both decodes. On the design
with the code schedule under the reviewed rules, the whole CI list of ``make
test`` at seed 1 passed in the team simulator, every FEC8 test included.
Decoded by the model's receiver, the captured frames of ``fec8_efficiency``
give a channel-data share of 97.57% over 2,499 FEC8 frames, and those of
``fec8_core_reset_sc`` and ``fec8_core_reset_sc_large`` hold all 13 replies,
with ``SC_LOST`` read as zero.

The four tests of back-to-back core resets passed at seed 1 in both
simulators on the design of release 1.3. In each of them every core reset
after the first found 2 to 32 markers of the one before pending, the queue
reached six messages, 4 of 16 replies (17 in FEC8) and 1 of 4 status messages
were lost, ``SC_LOST`` read 5 and ``SC_DUPLICATE`` read 1. Every core reset
but the first took a core-reset marker in flight or met a record boundary, and
the decode found 3 to 9 markers with reason ``0x00`` among them, as the model
predicts. A model with one message fewer lost, and one that kept the pending
markers instead of sending the whole set again, each made
``core_reset_run_sc`` fail on the uplink frames in Verilator, and the first
also made ``fec8_core_reset_run_sc_large`` fail in the team simulator.

The model's decoder takes a marker with reason ``0x00`` as a loss on its
channel and counts a stream error if a data record, an idle record or another
marker comes before the next marker with reason ``0x03``, so the clean decode
of the captured frames checks that rule on the design's output as well. A
model that sent such a marker with reason ``0x03``, and a decoder without the
rule, each failed the model's tests, and the first also failed the model step
of ``core_reset_run_sc``.

Top-level tests of the check unit
---------------------------------

The check unit's counters and status are read back through slow control, so
the model predicts every read from its own model of the unit
(``model/fel_check.py``), fed with the uplink words, payloads and codes that
it predicts and with the loopback words. The testbench drives ``up_loop_i``
from ``dv/tb/tb_loop_source.sv``, which delays ``up_data_o`` by a latency of 0
to 20 words, XORs error masks into chosen cycles, drops a word, and drives zero
while the source is off or before its first delayed word. Its events come from
the model in ``loop.hex``, and the model builds the same stream. Every uplink
frame is compared as in every other test, so the unit changes none.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus and checks
   * - ``check_internal``
     - Internal source in record, PRBS and loopback payload modes, in the
       standard code and in FEC8, across two scheduled code switches, with
       the PRBS check on and off. ``CHECK_COMPARE`` stays zero, ``CHECK_PRBS``
       is zero on PRBS payloads and counts on loopback payloads, and a clear
       of ``CHECK_PRBS`` is read back.
   * - ``check_inject``
     - Injection of t and t + 1 symbols per codeword once and in every frame,
       in both codes, a header injected once, and about 470 frames beyond
       correction, in which ``CHECK_COMPARE`` saturates, then a clear.
   * - ``check_loop``
     - Loopback source at latencies of 0, 7 and 20 words: bit errors in data
       and headers (near and missed headers), a lock loss from four missed
       headers, a latency change and a dropped word with their lock losses and
       relocks at the new phases, PRBS payloads with one frame beyond
       correction, the source off and on again, and a code switch found from
       the headers.
   * - ``check_enable``
     - Enable with inject once in one write (the first frame taken is
       injected), source switches in mid-traffic, a disable with the counters
       still afterwards, a disable with injected frames in flight, clears
       while counting in the cycle of an addition, and an uplink core reset, a
       priority reset and a channel reset that leave the unit decoding.
   * - ``check_seu``
     - ``seu_alarm`` with the unit enabled on the internal source and 600
       upsets, including the unit's voted cells, with ``SEU_CHECK`` and every
       counter read at the end. No counter but ``CHECK_FRAMES`` moves.

Top-level tests of zero suppression
-----------------------------------

The model applies the rule of Zero suppression in the interface specification
at each length byte and predicts every uplink frame and every ``SUPPRESSED``,
``BAD_PACKETS`` and ``DROPPED`` read. The scenarios of ``suppress_mix`` also
apply the rule on their own to the packets they send, and require for every
channel that the packets delivered in the frames the model decodes are those
sent less the bad ones and those removed with KEEP = 0, so the back end keeps
its event count for KEEP of 1 to 3.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus and checks
   * - ``suppress_mix``
     - Empty and non-empty packets on all channels, with suppression on some
       channels and off on others, at KEEP of 0 to 3 in turn, packets of
       length KEEP or less, bad CRCs on all-zero payloads, writes of KEEP and
       of the suppress bit while packets are in flight and in the cycle of a
       length byte, and reads of every channel's counters (1,360 frames).
   * - ``suppress_mix_large``
     - The same at 32 channels and 4 KiB regions (1,400 frames).
   * - ``fec8_suppress_mix``
     - The same in the FEC8 code, with every captured frame decoded clean.
   * - ``suppress_resets``
     - A channel reset and an uplink core reset in mid-packet, with
       suppressible packets whose second CRC byte falls at t_w (counted) and
       at t_w + 1 (discarded), and the first packet after each clear
       (880 frames).
   * - ``suppress_core_window``
     - Four uplink core resets written with their register access in the
       cycle of a frame enable e, one under each KEEP from 0 to 3, so that
       each is written in cycle e + 1 as the watchdog's core reset of an
       event at e would be. Nine channels each end a suppressible packet and
       nine others a bad packet in one of the cycles t_w - 4 to t_w + 4, a
       different one at each reset, so that every cycle of the sweep is met
       under every KEEP. Packets that end by t_w are counted and later ones
       are discarded. Six channels carry random suppressible traffic with a
       packet across each window. ``SUPPRESSED`` and ``BAD_PACKETS`` are read
       after every reset and at the end, with ``DROPPED``, ``WATCHDOG`` and
       ``SEU_STATUS`` (1,110 frames).
   * - ``suppress_watchdog_window``
     - The same sweep, with each core reset applied by the watchdog itself.
       The testbench holds the watchdog's boundary input low from frame
       enable e - 15 to enable e (136 cycles), so that e is the 16th enable
       without a boundary, at e = 235, 395, 555 and 715. An event moves one
       enable earlier at a time while payload e - 17 begins no record, which
       happens at no seed from 1 to 100. The model predicts the event at e,
       the core reset written in cycle 9e + 1, every uplink frame,
       ``seu_alarm_o`` in every cycle (high from 9e + 2 until each alarm
       clear), the alarm flag of the status messages (interval 64), and
       ``WATCHDOG`` and ``SEU_STATUS`` read after every event, besides the
       counters of ``suppress_core_window`` (1,110 frames).
   * - ``watchdog_boundary``
     - Mixed traffic with the boundary input held low from cycle 9m + 10,
       one cycle after the enable that takes payload m, to enable m + 17.
       Payload m is the latest up to 150 with a record beginning in its first
       half (117 at seed 1). The model predicts the event at m + 17, every
       uplink frame, ``seu_alarm_o`` in every cycle, ``WATCHDOG`` and
       ``SEU_STATUS``, and an alarm clear (320 frames).
   * - ``efficiency_suppress``
     - The ``efficiency`` load with suppression on for every channel and no
       empty packets, with the channel-data share measured over frames 500 to
       3,000 against the 97% target.
   * - ``seu_suppress``
     - ``seu_alarm`` (600 upsets in 3,000 frames) with
       suppression on and empty packets mixed in, every frame as predicted.

In record mode every payload of a working link passes a record boundary, so
no stimulus at the ports can fire the watchdog. ``suppress_watchdog_window``
forces the frame builder's boundary signal low at the monitor's input, while
the frame builder and the uplink go on untouched. The model judges payload
n - 1 at enable n, where the specification places the frame builder's report,
and a hold over cycle 9n hides its boundaries. A hold from enable e - 15 to e
therefore needs a record to begin in payload e - 17 alone, whose boundaries
restart the count at enable e - 16. ``watchdog_boundary`` checks the cycle of
the report: its hold starts one cycle after the enable that takes payload m,
so a report of payload m in any earlier cycle moves the event one enable
earlier. A record in the first half of payload m is chosen several cycles
before that enable, so a report made while the payload is built is caught.
Both scenarios find these payloads in the planned traffic and plan again,
which leaves the traffic up to them unchanged, so they plan at every seed.
``bcast_resets`` and ``bcast_start_at_reset`` place the watchdog's core reset
of their broadcast cases by the same rule and ask for a record in the first
half of payload e - 17, as ``watchdog_boundary`` does for payload m.
The model's own tests plan these four scenarios at seeds 1 to 10, and hold
the input from one cycle before or after an enable and up to one cycle before
an enable. A model that judged payload n - 1 one cycle earlier or later failed
them and the model step of ``suppress_watchdog_window`` or
``watchdog_boundary``.

During release 1.5, ``watchdog_boundary`` first failed on the design, which
reported a boundary in the cycle after the build step in which the record
began, so a payload whose last record began before its last build step was
followed by one more count and the event came one enable early (at enable 166
against 167, with the hold then placed after payload 150 at every seed). The
frame builder now keeps a payload's boundary until the next enable and reports
it in that cycle only. The frame builder's unit test (``make test
TEST=up_framer``) checks the report of every payload in the cycle of the next
enable and fails on a report in any other cycle.

Top-level tests of the clock-phase monitor
------------------------------------------

The monitor's model, ``model/fel_clkmon.py``, turns ``clk_mon_i`` into samples
and edges as the specification defines them and evaluates the monitor cycle by
cycle up to each register access. It applies the settings of each frame, the
spacing rule, the recorded edges and the settled cycle, the histogram windows
with their hold, loss and release, the ranges, alarms and counters, and the
offset record taken from the aligner's voted state in cycle 9n. It answers
every read of the monitor's registers and gives the clock-alarm flag of every
status message. Its tests (``model/test_fel_clkmon.py``) work the rules through
on edge lists written by hand: the spacing classes, a dither from cycle 8 to
cycle 0 of the next frame, the change rule around the settled cycle and across
the frame boundary, the wrap of both differences (D_o at 35, 36 and 37 bits
from the reference with limits 35 and 36), the window finish three
cycles after its last frame, hold, loss and release, the restart of the
settled cycle, and an offset slip from 71 to 0.

The testbench drives ``clk_mon_i`` from ``dv/tb/tb_clk_source.sv``, which plays
a list of transitions that the model writes (``clk.hex``), timed in ps from the
start of cycle 0. The model therefore knows the sample cycle of every rising
edge. No transition comes within 25 ps of a rising edge of ``clk_i``, so both
simulators capture the same samples, and glitches last whole cycles, as the
specification requires. The monitor is read back through slow control, and
every uplink frame is compared as in every other test. ``fel.py clkmon`` then
decodes the captured frames and compares every monitor read and the
clock-alarm flag of every status message with the model.

For a jitter that spans less than one cycle, the mean edge cycle of a window
plus half a cycle is an unbiased estimate of the edge position.
``clkmon_dither`` estimates each of its nine phases so from the bins read back
and reports the worst error against the source's phase. The error is
statistical, about 170 ps for one standard deviation at 64 edges a window in
the worst case, and it halves for every two steps of W. The requirements set no
target for it, so the check fails only if a histogram is missing or an
estimate is half a cycle or more from the source.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus and checks
   * - ``clkmon_dither``
     - The edge at a phase in each of the nine cycles (0.1, 1.35, 2.5, 3.8,
       4.62, 5.2, 6.45, 7.7 and 8.95 cycles) with a uniform jitter of +-0.49
       cycle, so that every phase but 2.5 dithers across a cycle boundary and
       the first and last dither from cycle 8 to cycle 0 of the next frame.
       The phase moves between settings by drifts of at most 0.45 cycle a
       frame. W = 6, two windows a setting, the second read whole and the
       first released. No fault, no alarm, the changes that the change rule
       gives, and an edge range of 0 to 1 with R_e = 8 and L_e = 1 at the
       last phase (1,320 frames).
   * - ``clkmon_drift``
     - A drift from cycle 3 out to cycle 6 and back, and down across the frame
       boundary to cycle 8 of the frame before and back, with R_e = 3 and
       L_e = 1. The edge alarm in ``CLKMON_STATUS`` and in the status messages,
       the range of -4 to 3 and the changes, the alarm kept through the global
       alarm clear, a range clear and a counter clear, and cleared by
       ``CLKMON_COMMAND``. A restart with the clock stopped, with the settled
       cycle read as cleared and the current value kept, then the clock
       resumed (540 frames).
   * - ``clkmon_faults``
     - A lost edge, whole-cycle glitches at spacings 2 to 7 (one doubled and
       one early edge each, no phase record, no edge alarm with L_e = 0), with
       counters read in cycle t + 3 of the missing edge's sample t (not yet
       counted) and in cycle t + 4 of an early edge's (counted), the fault
       alarm kept through the global, counter and range clears, a doubled edge
       just before the clock stops (``CLKMON_EDGE_PHASE`` still shows the edge
       before it), a stopped clock, and phase jumps later by 3, earlier by 3,
       earlier by 6 and later by 2 cycles with their counts and changes (600
       frames).
   * - ``clkmon_offset``
     - The aligner locked at offset 71, a slip of one bit to offset 0 read as
       one step of D_o and one change, a slip of five bits to offset 67 with
       the offset alarm, and a burst that unlocks the aligner and relocks it at
       the same offset with no change and no alarm. References 32, 31 and 30
       then put the relocked offset at D_o = 35, -36 and -35, with the offset
       and range read at each and the offset alarm set by magnitude 36 at
       L_o = 35 but not at L_o = 36 (540 frames).
   * - ``clkmon_windows``
     - Every access in the cycle in which a one-frame window finishes. W = 0
       with the held copy read while later windows are lost, a release and a
       counter clear in the cycle of a finish, the enable cleared from the
       frame after a window's last frame with that window held, windows
       abandoned by a new W and by the enable, a release with nothing held,
       and the next window numbered on (560 frames).
   * - ``clkmon_window_max``
     - W = 15 on the 8-channel build: one window of 32,768 frames with every
       edge in one cycle, its bin read as 32,768, then released (32,900
       frames).
   * - ``clkmon_resets``
     - Every access in the first cycle after a frame enable and every edge in
       cycle 1. The reset values read first after ``rst_ni``, then an uplink
       core reset, a channel reset and a priority reset, each alone in
       mid-window with the monitor's registers read before and after it, and
       ``rst_ni`` in mid-window (``+RESET_AT``), after which the whole run is
       repeated from reset (520 frames). A slow-control access cannot come in
       the cycle after ``rst_ni`` ends, because the downlink must lock first,
       so the first access after it is the first request after the lock.
   * - ``clkmon_seu``
     - ``seu_alarm`` with the monitor running (edge and offset, W = 4, an
       edge dithering from cycle 8 to cycle 0) and 600 upsets over the sites
       that include the monitor's voted cells, with every monitor register
       and ``SEU_CLKMON`` read at the end (3,000 frames).

These tests were run at seed 1 in both simulators on release 1.4 and pass, and
they run in CI (see CI time). ``clkmon_seu`` first failed on the input
synchronizer's own assertion, which did not allow for a copy reset for one
cycle by an upset of its reset synchronizer, and passes with that assertion
corrected. Each test was also made to fail once with the model changed: the
clock-alarm flag of the status messages inverted (all eight), and one rule each
(the change rule without its wrap, D_e and D_o without their wraps, spacing 5
taken as doubled, no hold for a release in the cycle of a finish, the window
number restarted by an uplink core reset, 15-bit bins, and one more count in
``SEU_CLKMON``). Seeds other than 1 were not run for them.

Top-level tests of the configuration broadcast
----------------------------------------------

The broadcast's model, ``model/fel_bcast.py``, is written from the
specification. It frames a message (length byte, bytes and CRC-8), keeps the
registers with their clamps, the busy window, refused writes and both
counters, finds the first cycle s of a start from the earliest cycle, the
launch cycle and, in mode 1, the bunch count predicted for cycle s + 4 from the
downlink's BC0 commands, places the repeats, and applies an uplink core reset
or an abort at T with the bit of cycle T held to its end and the lines high
from the next launch cycle. From this it gives the level of every line in
every cycle and the reply to every broadcast access, including the refusal
statuses ``0x02`` and ``0x03``. Every scenario writes the lines as a list of
changes (``cfg.hex``), so every top-level test, not only the broadcast's own,
compares ``fe_cfg_o`` with the model in every cycle and checks that the lines
are high in reset and just after ``rst_ni`` is asserted. Its tests
(``model/test_fel_bcast.py``) work through the specification's examples
(``01 A5 B0`` and ``02 12 34 0C``), the framing, the start after ``rst_ni``,
the idle time, the repeats, the refusals, a counter clear in the cycle of a
count, a core reset in mid-bit and at the last cycle of a send, the abort, the
predicted bunch count, a count just passed and the launch-cycle rule.

The testbench holds up to eight front-end receivers
(``dv/tb/tb_fe_receiver.sv``). Each samples one line at the rising edges of
``clk_mon_i``, moved by its own skew, and a change of the line from its setup
time before a sample to its hold time after it gives a value taken from a hash
of the seed, the receiver and the sample number, which the model computes in
the same way. The receiver finds start bits, shifts eight bits with bit 7
first, checks the stop bit and, after a framing error, waits for a high sample.
It writes every byte with the cycle of its start bit, or a framing error, and
its counts of samples and of changes inside its window. ``fel.py bcast``
compares all of this with the model's prediction for the same clock and lines
(``+BCAST_CHECK``). It also checks that every send of a completed start to the
receiver's line, where the model predicts no change inside the window, is found
with a good CRC and the bytes that the scenario wrote.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus and checks
   * - ``bcast_phases``
     - The edge monitor on with W = 5 and the front ends' clock at four
       phases in turn (1.5 cycles with a jitter of +-0.1, 8.95 and 4.0 with
       +-0.3, which dither across a cycle boundary, and 6.6 with +-0.1), moved
       between them by drifts of at most 0.45 cycle a frame. For each phase a
       whole window is held, its nine bins are read through slow control, and
       the launch cycle is set from them as the specification tells software
       to (the earlier of two adjacent bins, L = (p + 5) mod 9). A message of 6
       to 12 bytes then goes out on one, some or all lines, and four receivers
       with skews of 0 to 1,200 ps decode every byte and the CRC with no
       change inside their windows (1,300 frames).
   * - ``bcast_launch``
     - The clock 56 ps before the start of cycle 4, no jitter, and a one-byte
       message at each launch cycle 0 to 8, two of them repeated once. Of four
       receivers, one samples at the edge and one 80 ps after the start of
       cycle 5, so the lines change inside their windows at launch cycles 4
       and 5, and one with a setup time of 2,760 ps also at launch cycle 3. The
       model predicts the changes inside each window and the bytes that follow
       from them, and every other launch cycle is decoded without error (820
       frames).
   * - ``bcast_start``
     - The reset values, 32 bytes on every line with each register that refuses
       writes (control, bunch count, launch cycle, both mask words, start and a
       data word) written while they go out and answered with ``0x02``,
       ``BCAST_SENT`` and ``BCAST_REFUSED`` read and cleared, one byte on one
       line sent four times, bunch counts of 3564 and 4095 refused with
       ``0x03``, a start at count 900 at a launch cycle where ``bcnt_o`` steps
       to 900 between the first bit and the front end's sample of it, a start
       whose first bit falls on the earliest cycle w + 3, a count whose cycle
       has just passed, which waits for the next orbit while busy and waiting
       and refuses a start, and a retried start, which sends once (4,900
       frames).
   * - ``bcast_start_offset``
     - ``bcast_start`` without the orbit wait at another downlink bit offset,
       so that ``bcnt_o`` steps at another cycle of the frame. The start at
       count 900 goes out at launch cycle 0 here and 5 there, and both are
       sampled while ``bcnt_o`` shows 900. It begins with a start at count 5
       before the first BC0, which the counter running from ``rst_ni`` has
       passed, so the start waits until the BC0 moves ``bcnt_o`` back to zero
       and goes out when it shows 5 (1,340 frames).
   * - ``bcast_resets``
     - Every access in the first cycle after a frame enable. A channel reset of
       a masked channel and a priority reset in mid-message, which change
       nothing. A written core reset in the second of three sends, with a start
       right after it that waits for ten idle frames from the cycle h at which
       the lines returned high, and is then aborted by ``BCAST_START`` bit 1 in
       its first send. An abort with a start in one write. A start of mode 1 at
       a bunch count half an orbit ahead, aborted ten frames later while it
       waits, which reads ``BCAST_STATUS`` 3 before the abort and 4 after it,
       answers the abort with ``0x00``, leaves the lines high and counts in
       neither counter. A written core reset at the frame enable in which a
       send ends with a repeat still to come, the watchdog's core reset in
       mid-message with a start in cycle T + 1 (first bit in cycle T + 99 at L
       = 0), and ``rst_ni`` while every line is low (``+RESET_AT``), after
       which the whole run is repeated from reset (1,800 frames). The
       watchdog counts its event at enable e = T / 9 - 1 because its boundary
       input is held low from enable e - 15 to e. The start and the hold move
       one frame earlier at a time while payload e - 17 begins no record in
       its first half, which happens at 10 of the seeds 1 to 100 (by up to
       four frames, first at seed 16).
   * - ``bcast_large``
     - The 32-channel build: four bytes on all 32 lines sent twice, then one
       byte on line 31 alone, with both mask words read back (520 frames).
   * - ``bcast_seu``
     - The upset build with ``+UPSET_UNIT=14``: 54 upsets, three passes over
       the 18 sites of the broadcast, while 32 bytes go out twice on every
       line.
       ``SEU_BCAST`` is cleared at the start and read at the end, and its
       value comes from the model's count of disagreement cycles. The scenario
       stops unless every site of the unit takes a single upset between the
       clear and the read (900 frames).
   * - ``bcast_lengthened_count``
     - No BC0 until the counter from ``rst_ni`` wraps to zero in cycle 9m
       (m = 3564), and then one BC0 in cycle 9m + 7, which keeps ``bcnt_o``
       at zero for 16 cycles. A start of mode 1 at count 0 and launch cycle 1,
       accepted 25 frames before the wrap, finds two cycles that meet the
       rule, 9m + 1 and 9m + 10, and the front end would sample either at
       count 0. The scenario stops unless the model sends at the first. Two
       cycles of one launch cycle can meet the rule only if the BC0 comes five
       to seven cycles after the first of them, so the BC0 always follows the
       wait, while the count waited for is first shown during it (3,660
       frames).
   * - ``bcast_start_at_reset``
     - Every access in the cycle of a frame enable. The watchdog's core reset
       is placed at the access of a start, once on a unit idle since
       ``rst_ni`` and once in the first cycle after that message's last stop
       bit. Both starts are answered with ``0x00``, ``BCAST_STATUS`` reads 1
       and 3 five frames later, a write of ``BCAST_LAUNCH`` in between is
       refused with ``0x02``, and both messages go out whole with one repeat.
       ``seu_alarm_o`` is compared with the model (``+ALARM_CHECK``), with an
       alarm clear between the two resets. Each reset comes from a hold of
       the boundary input from enable e - 15 to e, and both starts move one
       frame later at a time while payload e - 17 of either hold begins no
       record in its first half, which happens at 10 of the seeds 1 to 100
       (by up to two frames, first at seed 9). The scenario stops unless each
       start's access is in the cycle of a core reset (440 frames).
   * - ``bcast_step_at_sample``
     - ``bcast_start_offset`` with the start at count 900 at launch cycle 8
       and the front ends' clock at edge cycle 3. After the first BC0
       ``bcnt_o`` steps in cycles 9n + 3, so it steps to 900 in cycle s + 4,
       the cycle in which the front end samples the first bit, and shows 899
       in cycles s - 2 to s + 3. The launch cycle is taken from the model's
       counter, and the scenario stops unless the step falls in cycle s + 4
       with no BC0 in cycles s - 2 to s + 4 and a front-end edge in cycle
       s + 4 (1,340 frames).
   * - ``seu_campaign_short``
     - The upset campaign (see Upset campaign): three starts of a 16-byte
       message, each sent twice on every line, at once, at a bunch count and
       at once again, while 600 upsets, which include the broadcast's own
       voted cells (unit 14), are injected. Every line is compared with the
       model in every cycle, and eight receivers decode the lines (1,600
       frames).

On release 1.5, each test was run at seed 1 in both simulators, and all
pass. ``bcast_lengthened_count``, ``bcast_start_at_reset`` and
``bcast_step_at_sample`` were also run at seeds 2 and 3 in both simulators,
and pass. Once their watchdog holds were placed from the planned traffic,
``bcast_resets`` and ``bcast_start_at_reset`` were run at seeds 1 to 4 in
both simulators, and also at the first seed at which each moves its hold (16
and 9), and all pass. Before that change ``bcast_resets`` did not plan at
seed 4. CI runs ``seu_campaign_short`` and ``bcast_seu`` in Verilator only,
as every upset test. No design failure was found. The table gives the seconds
of each test's own steps (model, simulation and checks, without the build), as
``make test TEST=name JOBS=3`` reports them for the team simulator and with
``SIM=verilator`` for Verilator, on a shared machine. The last three broadcast
tests were timed with ``JOBS=2``.

.. list-table::
   :header-rows: 1

   * - Test
     - Frames
     - Team simulator (s)
     - Verilator (s)
   * - ``bcast_phases``
     - 1,300
     - 8
     - 5
   * - ``bcast_launch``
     - 820
     - 8
     - 3
   * - ``bcast_start``
     - 4,900
     - 17
     - 16
   * - ``bcast_start_offset``
     - 1,340
     - 8
     - 5
   * - ``bcast_resets``
     - 1,800
     - 13
     - 9
   * - ``bcast_large``
     - 520
     - 9
     - 2
   * - ``bcast_seu``
     - 900
     - not run
     - 9
   * - ``bcast_lengthened_count``
     - 3,660
     - 9
     - 15
   * - ``bcast_start_at_reset``
     - 440
     - 4
     - 3
   * - ``bcast_step_at_sample``
     - 1,340
     - 6
     - 5
   * - ``seu_campaign_short``
     - 1,600
     - 16
     - 19

Each test but the last three broadcast tests was also made to fail with one
rule of the model changed, run in the team simulator unless named: the CRC
initial value 0x00 (``bcast_phases``, the lines differ from cycle 2,094), the
lines launched one cycle late (``bcast_launch``), bit 16 of the mask taken
from bit 1 of ``BCAST_MASK_HIGH`` (``bcast_start``), the bunch count predicted
for cycle s instead of s + 4 (``bcast_start_offset``, the lines differ from
cycle 414), the lines returned high at T + 1 instead of h (``bcast_resets``),
repeats without the idle byte (``bcast_large``) and bytes sent with bit 0 first
(``seu_campaign_short``, in Verilator, the lines differ from cycle 1,444). The
line check fails in every one of them. For the late launch and the bunch count
the scenario's own check of the model (the receivers' windows, and the first
bit sampled at the count) already stops the run before the simulation, so each
was run again with that check removed to show the line check failing. The
receiver check was made to fail on its own, with the lines unchanged, by
another bit of the receivers' draw (``bcast_launch``) and by reversed bytes in
the messages that the scenario expects (``bcast_phases``). In Verilator every
test also passes at seed 2. The tests run in CI (see CI time). Seeds other than
those given were not run for them.

Three faults were planted in a copy of the broadcast's RTL, one line each,
and run at seed 1 in both simulators as ``dv/mutants/run_mutants.py`` runs the
planted-fault table. With the count compared as ``bcnt_o`` shows
it two cycles before the first bit, without the steps up to the front end's
sample, the message of ``bcast_lengthened_count`` went out nine cycles late,
at the second cycle that meets the rule, and the lines differ from cycle
32,077. With a start dropped when a core reset comes in its cycle,
``bcast_start_at_reset`` fails from cycle 612, where the first message is
missing, while ``bcast_resets`` passes on the same copy in the team
simulator. With the step window compared with ``<`` instead of ``<=``, which
leaves a step in cycle s + 4 out of the predicted count, the start at count
900 of ``bcast_step_at_sample`` went out nine cycles late and the lines differ
from cycle 8,468 (162 line checks fail in each simulator), while
``bcast_start_offset`` passes on the same copy in both simulators.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - Test
     - Units
     - Checks
   * - ``prim``
     - voted cells, SEC-DED, RAM wrapper, reset tree
     - exhaustive single and double errors, forced upsets on every cell kind,
       illegal FSM states, pulses on one synchronizer
   * - ``sram_rows``
     - RAM wrapper with the macro model at 4096 rows
     - reads from both macro rows, reset of the row register, an upset in each
       copy reported, masked and repaired
   * - ``up_encoder``
     - frame timer, scrambler, RS encoders, gearbox
     - every frame in both codes against reedsolo and galois, the code
       changing from frame to frame in both directions with the scrambler
       history carried across, zero syndromes of every codeword read back,
       resets in mid-traffic
   * - ``up_framer``
     - frame builder, code schedule
     - payload bytes and their code against a behavioral model of the record
       stream and the code schedule, the selection order, core clear, PRBS and
       loopback in both codes, the switch frame with records across it, the
       code announcement and its send frame, available from the enable after
       its load and begun at least eight frames before its switch, writes
       while a change is pending (acted on at the switch, a write back to the
       old code giving a second change, a write of the pending code giving
       none), ``UP_MODE`` held while a change is pending, no change set
       outside record mode, ``rst_ni`` and core clears with a change pending,
       and a frame number wrap
   * - ``ingest_buf``
     - channel ingest, buffer manager
     - committed streams byte for byte through banks and bypass, roll-back,
       the write-wait bound at 32 channels, false resynchronization, bit flips
       and scrub, no scrub read of a row holding a partly filled word (from the
       testbench's own receiver), single flips of the open and roll-back
       words with the ingest disagreement in the cycle after, and poisoned
       words: double flips in mid-packet, at a word boundary, before a commit
       and before a roll-back, and in the same cycle as a first byte, a commit,
       a roll-back and a clear, with both words of every channel compared with
       the testbench's own poison record in every cycle, zero suppression at
       every KEEP with lengths 1 to KEEP + 2 and 255 and zero and non-zero
       bytes at every position, a length byte in the cycle after a suppressed
       packet, four suppressed packets back to back at peak input, a nearly
       full region, bad CRCs on all-zero payloads, and writes of KEEP and of
       the suppress bit at every byte position of a short packet, with an
       assertion that every change of a channel's visible commit pointer is
       exactly L + 1 or KEEP + 1 for the packet that became visible, and the
       word that holds the commit pointer, with a double-bit error in its
       bank copy, read in every cycle from t - 1 to t + 3 around the second
       CRC byte (cycle t) of a bad packet and of a packet removed or
       shortened at every KEEP, at every byte position of that pointer, which
       the bank answers up to t + 1 and the ingest from t + 2
       (``commit_word_case``)
   * - ``readout``
     - scheduler, staging engine
     - every record and grant against a behavioral model: round-robin,
       transfer counts, shadow writes, enable, preemption, priority reset,
       overflow, double-bit cut, channel and core reset, consecutive grants,
       fill bursts, a full ring and the read backlog, queue wrap, a cut past
       the ring end, a channel reset with four bursts queued, no idle record
       at 32, 64 and 128 bytes, single and double upsets of ring words with
       the cycle of every staging disagreement (``ring_upset``), and damaged
       records from double-bit ring words at a take and at the load, two in one
       record, reads past a record and past a cut, a cut and damaged record,
       and a core reset before the marker (``ring_damage``,
       ``ring_damage_cut``, ``ring_damage_reset``), and the start flag after
       a damaged record: on the channel's next record with a packet start
       after one without, at every ``since_flag``, judged on a cut length,
       kept when the flagged record is itself damaged at its load, and the
       flag-due state, read inside the staging unit because no port shows it,
       cleared by a channel reset, a core reset (also one in the cycle after a
       damaged word is read) and ``rst_ni``
       (``damage_flag``, ``damage_since_flag``, ``damage_cut_flag``,
       ``damage_load``, ``damage_flag_reset``), and the shadow load at an
       enable at which a priority reset, step 1 or an uplink core reset ends
       the active transfer, seen at the ports in the active burst size and
       count and in the grants and records of the next transfer, once with a
       second channel that the round-robin pointer would pick if the priority
       reset did not restart at channel 0 (``prio_reload``,
       ``prio_reload_order``, ``drop_reload``, ``core_reload``), and with
       shadow writes and priority resets at random enables (``reload_random``)
   * - ``dl_aligner``
     - aligner
     - lock from all 72 offsets, relock after every slip, 200,000 frames at a
       bit error rate of 1e-3, constant payloads, two upsets in two cores
   * - ``dl_decoder``
     - decoder
     - every single-byte error, random double-byte errors against an
       independent decoder, descrambler, user-valid rule and the restart of
       the PRBS check after a gap
   * - ``up_check``
     - uplink check unit with its decoding core
     - every register output in every cycle against ``dv/unit/check_ref.py``,
       an independent reference that decodes with reedsolo and keeps a result
       only if it is a codeword within t symbols: every single-symbol error
       (17 positions, 255 values, both codewords, both codes), random patterns
       of 1 to t and of t + 1 to 8 symbols with directed miscorrections,
       headers near both and neither on both sources, injection once and in
       every frame at every write phase, lock at every phase and the lock
       bound, unlock after four misses and not three, dropped and repeated
       words, the loopback code rule at every damaged-header case, code
       changes on the internal source, activity windows at every write phase,
       counter saturation and clears, and each reset net alone
   * - ``control``
     - fast-command unit, agent, register file, monitor
     - request round trips, duplicates and replay, aborts, CRC errors, six
       queue entries and a full queue, status timing, ``UP_CODE`` and
       ``UP_SWITCH`` through a change to FEC8 and back and in the cycle of an
       enable, the code flags and switch frame of status messages against a
       stand-in code schedule, counters, bunch counter, the alarm cycle by
       cycle and every ``SEU_*`` counter after upsets of the monitor, register
       file, agent SEC-DED words and one reset net, the wrap of the status
       sequence and frame numbers, and double-bit errors in priority-queue
       entries (queued replies and status messages sent as damaged messages,
       fill bytes into a poisoned entry, a poisoned empty entry cleaned by a
       new message, an upset in the cycle of a write) and in the stored request
       (a retry executes when the store is lost up to its access cycle)

The aligner, readout and encoder unit tests also run the SVA bind files of
their formal proofs.

Protocol models
---------------

``make model`` runs two Murphi models (rumur). The slow-control model has one
back end and one agent, with lost and corrupted frames, lost replies, retries
and a reset, and checks that every request executes at most once between
resets, that every accepted reply belongs to its request and carries the data
of its own execution, and that every run can finish. A second run of the same
model lets the back end reuse a sequence number and must find the case where a
new read is answered by the replay of an old one. That case is the reason the
specification requires a new number for every new request.

The readout model has two channels, a queue of three bursts and a ring of five
two-byte words, bursts of up to two words, two enables of staging, one word
request per enable with one enable of latency, a double-bit cut, a channel
reset, a core reset and the record choice. It checks that every record byte
comes from a ring word that its burst owns and that holds the right region
word, that no ring word is given twice, that no burst completes before all its
words are in the ring, that the specification's backlog recurrence equals the
words still to be requested, that each channel's bytes reach the back end in
order with every gap announced by a marker, that no channel has two bursts
staging, that no region overfills, and that a channel with data is granted
within nine enables. It explores about 4.3 million states (``make model``),
in 25 s on release 1.5 on a quiet machine and in 172 s on its final design
beside other work, inside the five-minute limit of each model run, and
a second run with one ring word fewer makes the ring limit bind on its own.
Cover points show that each of the three room limits stops a grant alone. What
it leaves out is listed in the known issues.

Formal proofs
-------------

``make formal`` runs SymbiYosys, one task per job, as many at once as the
cores found. Every task has a time limit, and a task that ends without a pass
(a failure, an error, a time-out or an undecided proof) fails the run. A task
in CI must finish within a quarter of its limit on a loaded two-core machine,
so a slower machine or a larger design still leaves a margin. The runner
prints each task's mode, depth, verdict, wall time, processor time and limit.
The tasks that take longer than CI allows are listed in ``formal/run.py`` with
their reasons, reported as not run by ``make formal``, and run by ``make
formal-long``. A frame is nine cycles.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit
     - Kind
   * - a copy driven free by the harness never reaches the vote, and equals
       the vote one cycle after the free drive stops
     - ``kk_tmr_reg``, ``kk_tmr_counter``, ``kk_tmr_fsm``
     - unbounded (abc pdr)
   * - every codeword has zero syndrome at alpha^0 to alpha^3 in the standard
       code and at alpha^0 to alpha^7 in FEC8, for free data bytes, any
       codeword length and a code that changes with the first bytes of a
       codeword
     - ``kk_up_rs_enc``
     - unbounded (k-induction on a step lemma proved for every state)
   * - exact headers at a free fixed offset o lock by cycle (o + 151) / 8 + 1,
       at most 28 cycles (3.1 frames), and within lock count plus one frames
     - ``kk_dl_aligner`` (lock count 3, threshold 3, window 8)
     - bounded, depth 38 cycles (4.2 frames)
   * - with zero codeword bits, exact headers lock at the offset and not
       earlier, by cycle (o + 79) / 8 + 1, at most 19 cycles (2.1 frames)
     - ``kk_dl_aligner`` (lock count 2)
     - bounded, depth 29 cycles (3.2 frames)
   * - every lock starts with an empty bad-frame history, no verdict due and a
       phase fixed by its offset, so every later lock behaves as a first lock
     - ``kk_dl_aligner`` (lock count 3, threshold 3, window 8)
     - unbounded (abc pdr)
   * - once locked, no bad verdict ever drops the lock or moves its offset
     - ``kk_dl_aligner`` (same size)
     - unbounded (abc pdr)
   * - with every verdict bad, a lock lasts at most 29 cycles (3.2 frames),
       inside the window, and a lock that broke this would show within 30
       cycles of its start, so the depth checks every lock that starts by
       cycle 38, which with the lemma above covers every lock
     - ``kk_dl_aligner`` (same size)
     - bounded, depth 70 cycles (7.8 frames)
   * - the read pointer moves only at completion, by the burst length or to
       the commit pointer seen at the grant on a cut, every burst starts where
       the last one ended, a grant covers min(active burst, K - P) bytes,
       completion comes exactly five enables after the grant, no channel has
       two bursts staging, at most one grant per enable, configuration loads
       exactly at the enables at which the channel is not in a transfer once
       that enable's uplink core reset, a completing priority reset and step 1
       of the grant rule have acted, every grant carries the burst size active
       after that load, a started or resumed transfer stays active exactly
       while bursts of its count are left, the scheduler never disagrees, and
       the staging unit only in the cycle after a ring read with an error
     - ``kk_readout`` (small size, resets and ring reads free)
     - bounded, depth 60 cycles (6.7 frames)
   * - with transfers of up to T bursts at C channels, a channel eligible at
       an enable with room is granted within (C - 1) T + 1 such enables
     - ``kk_readout`` (small size, no resets, ring reads free)
     - bounded: T = 1 at 30 cycles (3.3 frames), T = 2 at 39 cycles (4.3
       frames), T = 3 at 48 cycles (5.3 frames)
   * - a channel-reset marker is pending from its clear until it is taken,
       lowest channel first, and counts K - P of every clear of its channel
       since it was last taken, with K the held pointer at the clear
     - ``kk_readout`` (small size, resets and ring reads free)
     - bounded, depth 60 cycles (6.7 frames), in ``readout:safety``
   * - held bursts leave in grant order, and each record carries exactly the
       bytes of its grant with their committed values, or is cut and followed
       by a marker whose count reaches the commit pointer seen at the grant
     - ``kk_readout`` (small size, no resets, no ring word upset)
     - bounded, depth 60 cycles (6.7 frames), in ``make formal-long`` only
   * - four exact headers at one phase from a hunting cycle t1 lock the
       finder in cycle t1 + 28, whatever the other words hold
     - ``kk_up_find`` (header words and activity free)
     - unbounded (abc pdr)
   * - a hunting word that is not an exact header never locks, and every
       lock follows exact headers 9, 18 and 27 cycles before at its phase,
       all taken while hunting
     - ``kk_up_find`` (same)
     - unbounded (abc pdr)
   * - every unlock follows headers near neither header in the unlocking cycle
       and 9, 18 and 27 cycles before at the locked phase
     - ``kk_up_find`` (same)
     - unbounded (abc pdr)
   * - the zero codeword with one free error symbol in each codeword and a
       free header, behind a frame in the other code with free bytes, is
       corrected back to the zero codeword, flagged correctable, with the
       count of changed symbols, at exactly its result cycle
     - ``kk_up_rs_dec`` (both codes)
     - bounded, the result step 52 of 53 cycles
   * - with the edge monitor running from the first frame and every rising
       edge of ``clk_mon_i`` 8 to 10 samples after the one before it, no
       missing, doubled or early edge is counted and the fault alarm stays
       clear, whatever the other settings and commands
     - ``kk_clk_mon`` with its synchronizer
     - unbounded (abc pdr)
   * - no bin of an open window exceeds 2^W, a bin counts at most one edge
       in each frame of its window, and no held bin exceeds 2^W of its held
       window, for any edges in the frames that run the edge monitor and any
       settings at frame boundaries, at W of 0 to 2
     - ``kk_clk_mon_hist``
     - unbounded (k-induction, depth 4)
   * - the lines change only in the cycle after an advance, an unmasked line
       stays high while a message is sent, every line is high while the unit
       neither sends nor holds a cut bit, a launch puts a start bit 0 on
       every masked line and 1 on the others, the state stays legal and the
       sent pulse comes only at an advance
     - ``kk_fe_bcast`` (2 channels)
     - unbounded (abc pdr)
   * - a send of a message of M bytes with R repeats lasts less than
       90 (M (R + 1) + R) cycles, and the bit engine stays in range
     - ``kk_fe_bcast`` (2 channels)
     - unbounded (k-induction, depth 12)
   * - a start of mode 0 waits at most 108 cycles, and a cut bit is held for
       less than two frames
     - ``kk_fe_bcast`` (2 channels)
     - unbounded (k-induction, depth 12)

The decoding core's proof checks only its result step (the skip option), with
smtbmc and bitwuzla, which was far faster there than abc bmc3. The step from
the zero codeword to any codeword rests on the linearity of the syndromes, as
the solver and the search see the syndromes alone. The same frame checked from
reset, t errors in one codeword and free received bytes are in ``make
formal-long`` or unfinished (see the known issues).

The readout proofs in CI run at the smallest size at which requests collide:
two channels, 32-byte regions, bursts of at most 16 bytes, a staging queue of
four entries and a ring of 32 words. Both channels can stage at once, a
burst can be cut by its commit pointer, and a full queue stops a grant. The
queue and ring sizes are package defines (``KK_STAGE_BURSTS`` and
``KK_RING_WORDS``, 8 and 64 in every shipped build), and the other sizes are
parameters of the harness. At this size the queue limit binds before the ring
and backlog limits, which can bind only in the ``_wide`` tasks and in the
readout model. The ``_wide`` tasks keep three channels (two for the records
proof and its cover), 64-byte regions, bursts of up to 128 bytes, eight queue
entries and 64 ring words, and run in ``make formal-long``.

In the readout proofs the staging ring is replaced by a stand-in with the
same ports whose outputs are free, so the solver carries none of the ring
words. The safety and service proofs hold whatever the ring returns, with the
one constraint that a double-bit flag is raised only with the error flag. The
records proof also assumes that no ring word is upset: no read flags an error,
and each read returns the data of the word last written at its index, which an
assertion checks against every ring write. A ring read with an error that makes
the staging unit disagree is reached by a cover point (``readout:cover``), and
a ``0x04`` marker after a record damaged by a double-bit ring word by
``readout:damage_cover`` at step 56.

The three copies of every voted register in the readout share their input,
clock and reset, and the harness resets them in step 0, so they hold the same
value in every step. The readout proof script merges them, which leaves the
solver a third of the state. Masking of a corrupted copy is proved on each kind
of voted cell (``kk_tmr_reg``, ``kk_tmr_counter``, ``kk_tmr_fsm``). The bounded
readout proofs use abc bmc3, which was about twice as fast as smtbmc on them,
except ``readout:safety``, which uses bitwuzla. The covers use smtbmc with
yices, except ``readout:records_cover``, which uses boolector. In ``readout:service_cover`` and ``damage_cover`` the covers
are checked only from a few steps before the first step at which their late
cover can be reached (the skip option of the task), because the checks at the
earlier steps took most of the time. Their other covers are reached there as
well, and earlier in ``readout:cover``. ``readout:records_cover`` checks its
covers from step 56, the first step at which the second record can leave. A run
that checked from step 46 on reached the staging covers at step 46 and a marker
at step 47, and the second record first at step 56.

``readout:records`` gives abc its assumptions back as separate outputs
(``unfold -s``) before the sequential sweep, so that ``scorr -c`` can merge
signals that are equal only under them, and folds them again before bmc3.
This leaves 1163 of the 1501 flops and about half of the and nodes. bmc3 runs
with the glucose solver (``-g``), which reached step 50 in two thirds of the
time of its default solver without the sweep and kept pace with it after the
sweep. The proof still takes longer than CI allows (see the known issues).

The table gives the tasks of ``make formal`` with the times of a run during
release 1.4, and those of the ``clk_mon`` tasks (release 1.4) and the
``fe_bcast`` tasks (release 1.5) from their own runs described below.

.. list-table:: CI tasks (``make formal``)
   :header-rows: 1

   * - Task
     - Mode and engine
     - Depth
     - Limit (s)
     - Wall time (s)
     - Processor time (s)
   * - ``tmr_reg``, ``tmr_counter``, ``tmr_fsm`` (eight tasks)
     - prove, abc pdr, and cover, smtbmc yices
     - unbounded, covers 6 to 16 cycles
     - 120
     - 1 or less each
     - under 1 each
   * - ``up_rs_enc:facts_root0`` to ``facts_root7``
     - bmc, smtbmc bitwuzla
     - every state
     - 600
     - 4 to 18
     - 4 to 17 (95 in all)
   * - ``up_rs_enc:steps_root0`` to ``steps_root7``
     - bmc, smtbmc bitwuzla
     - every state
     - 600
     - 9 to 17
     - 8 to 17 (92 in all)
   * - ``up_rs_enc:update_root0`` to ``update_root7``
     - bmc, smtbmc bitwuzla
     - every state
     - 600
     - 7 to 68
     - 7 to 67 (220 in all)
   * - ``up_rs_enc:prove_root0`` to ``prove_root7``
     - prove, smtbmc bitwuzla
     - unbounded
     - 300
     - 5 to 11
     - 5 to 10 (52 in all)
   * - ``up_rs_enc:cover``
     - cover, smtbmc yices
     - 16 cycles
     - 300
     - 19
     - 18
   * - ``dl_aligner:lock``
     - bmc, smtbmc yices
     - 38 cycles (4.2 frames)
     - 600
     - 60
     - 60
   * - ``dl_aligner:lock_zero``
     - bmc, smtbmc yices
     - 29 cycles (3.2 frames)
     - 600
     - 53
     - 53
   * - ``dl_aligner:hold``
     - prove, abc pdr
     - unbounded
     - 300
     - 23
     - 22
   * - ``dl_aligner:lock_start``
     - prove, abc pdr
     - unbounded
     - 300
     - 27
     - 26
   * - ``dl_aligner:unlock``
     - bmc, smtbmc yices
     - 70 cycles (7.8 frames)
     - 600
     - 27
     - 27
   * - ``dl_aligner:hold_cover``
     - cover, smtbmc yices
     - 64 cycles (7.1 frames)
     - 300
     - 29
     - 28
   * - ``dl_aligner:unlock_cover``
     - cover, smtbmc yices
     - 56 cycles (6.2 frames)
     - 300
     - 23
     - 22
   * - ``readout:safety``
     - bmc, smtbmc bitwuzla
     - 60 cycles (6.7 frames)
     - 2400
     - 309
     - 312
   * - ``readout:service``
     - bmc, abc bmc3
     - 30 cycles (3.3 frames)
     - 2400
     - 46
     - 33
   * - ``readout:service_2``
     - bmc, abc bmc3
     - 39 cycles (4.3 frames)
     - 2400
     - 62
     - 61
   * - ``readout:service_3``
     - bmc, abc bmc3
     - 48 cycles (5.3 frames)
     - 2400
     - 100
     - 99
   * - ``readout:cover``
     - cover, smtbmc yices
     - 36 cycles (4.0 frames)
     - 1800
     - 31
     - 30
   * - ``readout:service_cover``
     - cover, smtbmc yices
     - 60 cycles (6.7 frames)
     - 1800
     - 128
     - 127
   * - ``readout:damage_cover``
     - cover, smtbmc yices
     - 58 cycles (6.4 frames)
     - 2400
     - 221
     - 220
   * - ``readout:records_cover``
     - cover, smtbmc boolector
     - 60 cycles (6.7 frames)
     - 3600
     - 270
     - 247
   * - ``ingest:pointer``
     - prove, smtbmc yices
     - unbounded
     - 300
     - 2
     - 2
   * - ``ingest:bytes``
     - prove, smtbmc bitwuzla
     - unbounded
     - 300
     - 60
     - 60
   * - ``ingest:cover``
     - cover, smtbmc yices
     - 20 cycles
     - 300
     - 7
     - 7
   * - ``up_find:lock``
     - prove, abc pdr
     - unbounded
     - 300
     - 25
     - 24
   * - ``up_find:exact``
     - prove, abc pdr
     - unbounded
     - 300
     - 48
     - 47
   * - ``up_find:unlock``
     - prove, abc pdr
     - unbounded
     - 300
     - 60
     - 59
   * - ``up_find:cover``
     - cover, smtbmc yices
     - 72 cycles (8.0 frames)
     - 300
     - 33
     - 32
   * - ``up_rs_dec:standard_after``
     - bmc, smtbmc bitwuzla
     - result step 52 of 53 cycles
     - 600
     - 120
     - 119
   * - ``up_rs_dec:fec8_after``
     - bmc, smtbmc bitwuzla
     - result step 52 of 53 cycles
     - 600
     - 138
     - 137
   * - ``up_rs_dec:cover``
     - cover, smtbmc bitwuzla
     - result step 43 of 44 cycles
     - 600
     - 47
     - 46
   * - ``clk_mon:spacing``, ``bins``
     - prove, abc pdr, and prove, smtbmc yices
     - unbounded
     - 300
     - 11, 2
     - 8, 1
   * - ``fe_bcast:lines``, ``send``, ``wait``
     - prove, abc pdr, and prove, smtbmc yices twice
     - unbounded
     - 300
     - 6, 29, 1
     - 5, 28, 1

The times were measured during release 1.4 with ``make formal JOBS=2`` on two
cores of the shared machine (``taskset -c 3-4``), with little else on them. The
run passed its 66 tasks in 1239 s with 2283 s of processor time, every task
within a quarter of its limit (``up_rs_dec:fec8_after`` at 23%). Before the
engine changes below, the same target passed in 1998 s with 2577 s of processor
time, beside ``make mutants JOBS=2`` and single proof tasks on the same two
cores.

The ``readout:safety`` row is later. It was measured with ``python3
formal/run.py --only readout:safety --jobs 1`` on the loaded machine, beside
one other proof task, after the configuration load and channel-reset marker
properties were added. With abc bmc3 the same task then took 1390 s of
processor time. With bitwuzla it fails ``a_marker_count`` at step 11 on a
scheduler that counts a marker from the commit pointer instead of the held
pointer, and ``a_config_load`` at step 56 on one whose configuration load
ignores a completing priority reset. In the second case bitwuzla found the
failure after 230 s but had not written the trace 25 minutes later, so a
failing run of this task can last until its time-out.

For the largest tasks the other engines that work here were tried during
release 1.4 on the same property, depth and skip, one task at a time on the
same two loaded cores.
Processor times are those of sby and every process it started. An engine was
kept only where it reached the same verdict (the same covers at the same
steps) in less processor time.

.. list-table:: Engines tried (processor time, s)
   :header-rows: 1

   * - Task
     - Engine in use before
     - Other engines
     - Kept
   * - ``up_rs_enc:facts_root0`` to ``facts_root7``
     - abc bmc3: 4, 6, 17, 39, 47, 43, 39, 61 (256 in all)
     - smtbmc bitwuzla: 4, 9, 11, 18, 13, 17, 20, 15 (107 in all)
     - smtbmc bitwuzla
   * - ``dl_aligner:unlock``
     - smtbmc bitwuzla: 91
     - smtbmc yices: 23, depth 70 passed. smtbmc boolector: no verdict after
       120 s, stopped
     - smtbmc yices
   * - ``dl_aligner:lock_zero``
     - smtbmc yices: 50
     - smtbmc bitwuzla: no verdict after 70 s, stopped
     - smtbmc yices
   * - ``readout:safety`` (later, with the marker properties)
     - abc bmc3: 1390
     - smtbmc bitwuzla: 312, depth 60 passed
     - smtbmc bitwuzla
   * - ``readout:records_cover``
     - smtbmc yices: 293
     - smtbmc boolector: 247, the same five covers at step 56
     - smtbmc boolector
   * - ``readout:damage_cover``
     - smtbmc yices: 245
     - smtbmc boolector: stopped at step 55 of 58 after 147 s of solver time
     - smtbmc yices
   * - ``up_rs_dec:fec8_after``
     - smtbmc bitwuzla: 131
     - smtbmc yices: no verdict at the 600 s limit. smtbmc boolector: no
       verdict after 121 s of solver time, stopped
     - smtbmc bitwuzla
   * - ``up_rs_enc:update_root3``
     - smtbmc bitwuzla: 73
     - smtbmc boolector: no verdict after 102 s of solver time. abc bmc3: no
       verdict after 66 s of solver time. smtbmc yices: no verdict after
       80 s. All stopped
     - smtbmc bitwuzla

The ``clk_mon`` tasks were measured on release 1.4 with ``python3
formal/run.py --only clk_mon --jobs 2`` (the same as ``make formal JOBS=2
FORMAL_OPTIONS=--only=clk_mon``) on three shared cores of the loaded
machine. The spacing
proof takes the whole monitor behind its synchronizer, with frame enables as
the frame timer gives them. The bins proof takes the histogram alone, with its
own sample phase and settings that change only at frame boundaries, and adds
the facts that make the bound inductive (the frame index within the window and
one edge per bin and frame). Each was run once against a planted fault. With
an edge at a spacing of 8 counted as early, the spacing proof failed with a
trace at step 22. With every
edge counted in every bin, the induction of the bins proof failed, so the task
did not pass.

The ``fe_bcast`` proof takes the broadcast unit at two channels. Its registers
are free while the unit is idle and hold while it is busy, a start comes only
while it is idle, the core reset comes at frame enables, and two register
accesses are at least two frames apart, as slow-control requests are, so at
most one launch write lands while a cut bit is held. The three copies of every
voted register are merged. The send task ties the cycles of a send to the bits
sent so far and the wait task ties a wait to the idle time, which makes both
bounds inductive. On release 1.5 the lines task passed in 6 s, the send task in
29 s and the wait task in 1 s, with ``python3 formal/run.py --only fe_bcast
--jobs 1`` (the same as ``make formal JOBS=1 FORMAL_OPTIONS=--only=fe_bcast``)
on six shared cores. The properties that the unit does not state itself (a
legal state and the length of a held bit) are bound to it from
``formal/fe_bcast/kk_fe_bcast_sva.sv`` in every top-level build of both
simulators, but not in the netlist run.

Each property was broken once in a copy, and each copy failed with a trace:
lines set high at every cycle instead of every advance (step 126), unmasked
lines following the message (step 91), the hold flag never set (step 93), a
start bit of 1 (step 91), state code 3 written at a start (step 19), the sent
pulse moved to the advance (step 361), the quiet time made 18 cycles longer
(step 147) and the spacing of register accesses removed, with the facts that
make the hold bound inductive dropped (step 22). The send task failed with a
send bound one cycle short (step 360), with a repeat added to every start (step
361), with bit counts limited to 8 (step 194) and with byte indices kept below
the gap (step 352). Its induction fails on states that cannot be reached before
the base case reaches a send, so these traces were searched with abc pdr, or
with abc bmc3 to depth 400 for a one-byte message without repeats, aborts or
core resets. The bound on the send count was not broken on its own, because a
trace needs a repeat and 470 steps.

The ingest proof (``formal/ingest``) drives channel 0 of an 8-channel build
with 512-byte regions from free bytes, free suppress pairs, free clears and
discards, free read pointers, staging reads and bank grants, and keeps its own
packet tracking, CRC-16 (written out in the harness), zero test and commit
pointer. ``ingest:pointer`` proves by induction (depth 2) that the commit
pointer equals that reference in every cycle, so a good packet advances it by
exactly L + 1, KEEP + 1 or 0 and it moves at no other time but a clear. The
same task proves that the held pointer the scheduler reads for a channel reset
already holds the packet whose second CRC byte came in the cycle before, also
when a clear in the current cycle discards that commit.
``ingest:bytes`` proves by induction that in the cycle after a good packet
every byte it committed is found at its pointer in the open word, a queued
word or the last word written to its address, so a shortened packet holds the
length byte KEEP and the first KEEP payload bytes. ``ingest:cover`` reaches a
removed packet, a shortened packet in the open word, a word completed again
from the queue and a whole packet from the bank within 20 cycles. The proof
starts at the length bytes that the ingest stores, so hunt, skip and the fit
test are outside it. It assumes that a queued word reaches its bank before a
fifth word is completed, the Write wait bound of the interface specification.
The secded decoder is read through a stand-in without ``$onehot``, which the
proof tool's front end rejects, and the proof asserts a zero syndrome on every
word decoded, where the two agree. On release 1.3 the three tasks took 3 s,
66 to 71 s and 10 s on one core of the loaded machine.

The long proofs were run on the final design of release 1.5 by the command of
``make formal-long`` (``formal/run.py --long``) in two parts, beside other work
on the eight-core machine: every proof but those of the check unit with three
jobs, and then the check unit's two proofs (``up_rs_dec`` and ``up_find``) with
four jobs, after their RTL had last changed. Of 89 tasks, 83 passed and six
ended at their 3,600 s limit without a verdict, so the target fails, as it
must. The first part took 2,867 s with 7,914 s of processor time, and the
second 7,203 s on the clock, because two of the six tasks that reached their
limit could start only when the first four had ended. The tasks that ``make
formal`` leaves out gave:

.. list-table::
   :header-rows: 1

   * - Task
     - Depth
     - Verdict
     - Wall time (s)
   * - ``readout:records``
     - 60 cycles
     - pass
     - 491
   * - ``readout:safety_wide``
     - 60 cycles
     - pass
     - 233
   * - ``readout:service_wide``
     - 48 cycles
     - pass
     - 160
   * - ``readout:service_2_wide``
     - 57 cycles
     - pass
     - 302
   * - ``readout:service_3_wide``
     - 66 cycles
     - pass
     - 464
   * - ``readout:records_wide``
     - 60 cycles
     - pass
     - 1,579
   * - ``readout:cover_wide``
     - 36 cycles
     - pass
     - 83
   * - ``readout:service_cover_wide``
     - 60 cycles
     - pass
     - 401
   * - ``readout:damage_cover_wide``
     - 58 cycles
     - pass
     - 1,288
   * - ``readout:records_cover_wide``
     - 60 cycles
     - pass
     - 1,781
   * - ``up_rs_dec:standard``
     - result step of 44 cycles
     - pass
     - 32
   * - ``up_rs_dec:fec8``
     - result step of 44 cycles
     - pass
     - 68
   * - ``up_rs_dec:standard_two``
     - result step of 44 cycles
     - no verdict (time-out)
     - 3,601
   * - ``up_rs_dec:fec8_four``
     - result step of 44 cycles
     - no verdict (time-out)
     - 3,601
   * - ``up_rs_dec:free_root0``
     - result step of 44 cycles
     - no verdict (time-out)
     - 3,601
   * - ``up_rs_dec:free_root1``
     - result step of 44 cycles
     - no verdict (time-out)
     - 3,601
   * - ``up_rs_dec:free_root2``
     - result step of 44 cycles
     - no verdict (time-out)
     - 3,602
   * - ``up_rs_dec:free_root3``
     - result step of 44 cycles
     - no verdict (time-out)
     - 3,601

Timing sign-off
---------------

The full default build is synthesized at the slow corner (SS, 0.63 V) with the
period and port delays of ``syn/constraints.sdc``. ``make synth`` and ``make
pnr`` fail if the worst setup slack of the full design is negative, under an
ideal clock or as estimated with a clock tree, wires and port buffers, and if
either figure is missing or cannot be read. Both judge the summary through one
function of ``syn/check_reports.py``, which ``make synth`` calls with
``--synthesis-only``. The full-size synthesis also times recovery from the
three reset synchronizers, which a unit leaves cut until its floorplan, but
with the reset nets unloaded (see the known issues, Reset tree timing).

Each unit is laid out alone, and ``make pnr`` fails on negative setup or hold
slack at either corner of a unit, on a port without both delays, on an
unrouted net and on a router violation. The units take the block's port
budgets on every port, so the paths between units and the top level's own
logic are timed for setup only in the full-size synthesis (see the known
issues, Timing between units and Reset tree timing).

The check was shown to fail on copies of the full-size synthesis summary in a
folder of their own. With -50 ps as the ideal-clock slack, or as the estimate,
it reported that figure and ``make synth`` stopped with an error. It also
failed on a summary without the estimate and on one whose slack could not be
parsed.

Gate-level simulation
---------------------

``make pnr`` runs ``ded_short`` on the synthesized netlist of the full default
build, started from unknown register values, with the two bank words'
double-bit errors applied through the macro model. The netlist is simulated
without timing, with cell models written from the Liberty functions by
``syn/cell_models.py`` and compared with the kit's models before each run.
The testbench checks that every output is known in reset, in the cycle after
its release and in every cycle to the end of the test (``up_data_o``,
``up_frame_o``, ``fc_o``, ``bcnt_o``, ``dl_user_valid_o``, ``dl_locked_o``,
``seu_alarm_o``, and ``dl_user_o`` while it is valid). ``ded_short`` passed
on the netlist of release 1.5 in ``make pnr``, and ``e2e_one_channel`` and
the full ``ded`` passed on the netlist of release 1.0.

Coverage
--------

``make coverage`` builds every unit testbench and the default build of the top
level, with and without the upset sites, in Verilator with line and user
coverage and the cover points of the test plan bound from ``dv/coverage``. It
runs the unit tests and the CI list's tests of the default build at seed 1,
merges the data with ``verilator_coverage`` and annotates the sources. The
tests of the other builds run in the team simulator only, except a test that
reaches a cover point that no test of the default build reaches. Such a test
is listed in ``COVERAGE_KEEP`` of ``dv/tests/run.py`` with its cover point and
keeps its own build in the coverage run. One test is listed there:

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Cover point
   * - ``clkmon_window_max``
     - 8 channels with 512 B
     - ``c_clkmon_window_max`` (a window of 32,768 frames finishes)

Lines and branches are therefore measured over the unit tests and the default
build's top-level tests with this one test added. The figures per file and
every uncovered line and branch are written to ``build/coverage/report.txt``.
The target fails below 90% of the RTL's lines or branches, when the data of a
unit or of a top-level test of the coverage run is missing or cannot be parsed,
when an exclusion no longer matches its line, and when a cover point is not
hit. Verilator places points on procedural code only, so continuous assignments
and the conditional operator are not measured. Exclusions are listed with their
reasons in ``dv/coverage/exclusions.tsv`` (unreachable defaults of full case
statements, constant functions used only for parameters, and the top's property
declaration), and the report also gives the figures before them. In ``make
coverage`` on release 1.5, fourteen lines are left uncovered although the tests
reach them: the branches of the function in ``kk_rd_head`` that decides which
ring reads carry record bytes, those of the check unit's header-class function,
and those of the agent's function that turns the register file's status into a
reply status, which every reply passes through. Verilator 5.052 counts no
branch whose body ends in a ``return``, as a 20-line module with the same
function shows.

The cover points, in ``dv/coverage/cover_points.tsv``, are a packet spanning a
frame boundary while a priority message preempts, a bad frame from a slip in
the middle of a slow-control request, a shadow write during a transfer, upsets
of two units in one cycle, a double-bit cut followed by its marker, each reset
alone under traffic followed by an access in the first cycle after it, a full
buffer region, a full priority queue, a duplicate and a replay, and an
uncorrectable downlink frame with a nonzero fast command. The check unit adds
eighteen, in ``dv/coverage/cover_check.sv``: a correction at t and an
uncorrectable codeword in each code, a locator root just ahead of the
shortened codeword, a lock at each of the nine word phases on the loopback
source, a relock after a lock loss, a code change on the loopback source
decoded from its first frame, an inject-once landing in the first frame after
an enable, and a saturated counter. A miscorrection cannot be told from a
correction inside the unit, so the t + 1 points count uncorrectable codewords.

The configuration broadcast adds fourteen, in ``dv/coverage/cover_bcast.sv``:
a launch in each start mode, a start of mode 1 waiting across the wrap of the
bunch count, one-byte and 32-byte messages, launches at cycles 0 and 8, a
repeat sent to its end, an abort while sending and while waiting, a core reset
while sending and in the last cycle of a send, and writes refused with status
``0x02`` and ``0x03``. During release 1.5, the six broadcast tests, run at
seed 1 in Verilator with coverage (as ``make coverage-top`` runs them, one
test at a time), hit thirteen, and covered 74 of 76 lines and every branch of
``kk_fe_bcast.sv`` and 60 of 64 lines and 9 of 10 branches of
``kk_regfile_bcast.sv``. ``c_bcast_abort_waiting`` is hit by ``bcast_resets``
since it aborts a start of mode 1 that waits for its bunch count, twice in a
run at seed 1 (once before ``rst_ni`` and once after). The whole ``make
coverage`` of the CI run of release 1.5 hit all 64 cover points.

Planted faults
--------------

``dv/mutants/mutants.tsv`` holds 72 deliberate test bugs, one-line faults drawn
by ``dv/mutants/draw.py`` with shuf, half in control logic. ``make mutants``
applies each to a copy of the RTL and runs its unit test in the team simulator
(``--sim verilator`` selects Verilator), as many at once as there are cores.
A row whose test is written ``top:name`` runs that top-level test of the list
instead, on model vectors that every faulted copy shares, and the simulation's
own log decides whether the faulted design ran.
A unit test's model step, where it has one, runs once per run in the unfaulted
tree, and every faulted copy runs the whole test on its files (see CI time).
In the team simulator a run ends at its first error. A fault is killed when its
test fails or its cycle watchdog fires. Kills, waived
faults, faults proved equivalent, known survivors, new survivors and errors are
counted apart, and only kills count as passed. A new survivor, a build error, a
wall-clock time-out or a row whose old text is not at its line fails the run,
and so does a table with more than two waived rows.
A row whose status says it is equivalent is proved so by
``dv/mutants/prove_equivalent.py`` (Yosys ``equiv_make``, ``equiv_simple`` and
``equiv_induct`` on the flattened module) whenever it survives. A net that the
fault itself changes can be left out of the matching (m44), and every output
and register must still be proven equal. m39 is proved on a miter of the
original and the faulted staging unit, with the ring and the packet-start scan
cut out of both copies (their inputs are compared as miter outputs and their
outputs are shared), from the all-zero state, which is the reset state of
every flop, by ABC's ``lcorr``, ``dc2``, ``scorr`` and ``dprove``. Only ABC's
status ``snl_UNSAT`` counts as a proof. An identical copy proves, m05, m10,
m31, m38 and m40 give counterexamples, and m30 ends undecided. On release 1.3
the proof took 63 to 79 s on one core.

Rows whose text only moved keep their fault and follow it to its new line.
Six rows once left the table on removed or rewritten lines without being shown
to survive or die: m05, m10, m11 and m30 on the staging slots that the ring
replaced, m19 on the agent's rewritten access line and m17 when the agent's
frame counter was removed. They are back under their own ids, each with its
original fault on the line that does the same job today: the due test of a
held burst (m05, ``==`` to ``!=``), the frame-enable test of a held burst
(m10, ``&&`` to ``||``), the valid bit of a bank read request (m11), the
issued flag of a burst (m30), the register access of a request that is no
replay (m19) and the saturation of the status sequence counter (m17). Every
one is killed by the existing tests. The rows drawn in their place earlier
(m31 to m35) stay.

When the per-channel registers were moved out of ``kk_regfile.sv`` into
``kk_regfile_channels.sv``, m08 followed the reset value of the channel enable
into the new file, and m06, m13, m26 and m36 followed their text to its new
lines in ``kk_regfile.sv``. The new file joined the control unit's pool in
``draw.py``. All five rows were run again in the team simulator
(``run_mutants.py --id``) and the control unit test killed each of them.

Rows m36 to m44 cover the run-time FEC8 code. ``draw.py --changed-since
3412c23`` limits the pool to lines added or changed since that revision, and
``--units`` to the named units. Five rows were drawn from the encoder, control
and readout units, then four from the frame builder and the code schedule once
their final version was merged. One of the nine replaces m17.

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Fault
     - Test
     - Result
   * - m36
     - ``kk_regfile.sv`` 475
     - ``==`` to ``!=`` on the current code read from UP_CODE
     - control
     - killed
   * - m37
     - ``kk_sc_agent.sv`` 387
     - ``==`` to ``!=`` on the current code in the status message
     - control
     - killed
   * - m38
     - ``kk_rd_stage.sv`` 312
     - ``&`` to ``|`` in the clear of the flag-due channels
     - readout
     - killed
   * - m39
     - ``kk_rd_stage.sv`` 414
     - packet-start bit set at the grant
     - readout
     - proved equivalent
   * - m40
     - ``kk_rd_stage.sv`` 376
     - ``<`` to ``<=`` in the packet-start test of a burst
     - readout
     - killed by ``damage_flag_edge``
   * - m41
     - ``kk_up_records.sv`` 419
     - ``&&`` to ``||`` in the save of the channel a priority record displaces
     - up_framer
     - killed
   * - m42
     - ``kk_up_framer.sv`` 135
     - ``-`` to ``+`` in the space left for idle fill
     - up_framer
     - killed
   * - m43
     - ``kk_up_code.sv`` 51
     - record mode set outside the enable
     - up_framer
     - proved equivalent
   * - m44
     - ``kk_up_records.sv`` 229
     - active flag of a starting record cleared
     - up_framer
     - proved equivalent

Rows m45 to m52 cover the uplink check unit, drawn with ``draw.py --units
up_check --add-control 4 --add-data 4`` once its unit test passed.

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Fault
     - Test
     - Result
   * - m45
     - ``kk_up_check.sv`` 265
     - ``&&`` to ``||`` in the compare flag of a new frame
     - up_check
     - killed
   * - m46
     - ``kk_up_check.sv`` 187
     - the injection capture cleared while the unit is active instead of while
       it is held in reset
     - up_check
     - killed
   * - m47
     - ``kk_up_rs_dec.sv`` 86
     - ``==`` to ``!=`` in the valid of the decoder result
     - up_check
     - killed
   * - m48
     - ``kk_up_ribm.sv`` 41
     - ``+`` to ``-`` in the bound test of the solver's shifted cells
     - up_check
     - killed
   * - m49
     - ``kk_up_rs_syndrome.sv`` 112
     - ``==`` to ``!=`` in the syndrome slot that a word steps
     - up_check
     - killed
   * - m50
     - ``kk_up_pcheck.sv`` 136
     - ``&`` to ``|`` in the mask of PRBS-checked bits
     - up_check
     - killed
   * - m51
     - ``kk_up_find.sv`` 294
     - ``||`` to ``&&`` between the finder's phase and state disagreements
     - up_check
     - killed by ``copy_upsets``
   * - m52
     - ``kk_up_rs_syndrome.sv`` 146
     - a solve never finding the syndromes of its frame
     - up_check
     - killed

m51 first survived the unit test, because no test upset the finder's cells.
The case ``copy_upsets`` now flips one copy of each of the unit's 30 voted
cells for a cycle under traffic, on both sources and in every copy, and
requires the disagreement in that cycle with every output unchanged.

The readout case ``damage_flag_edge`` damages a record of channel 2 whose next
record ends exactly at a length byte (``pkt_left`` equal to its length of 32).
That record must carry no start flag and leave the channel flag-due, and the
record after it must take the forced flag at byte 64.

m39 cannot be seen at the ports. The bit is recomputed in the cycle after the
grant and read only when the burst is loaded, which needs it staged, so the
value set at the grant never reaches a port. The miter proof above shows it.

Rows m53 to m58 cover zero suppression, drawn with ``draw.py --units
ingest_buf --changed-since dcb0c95 --add-control 3 --add-data 3`` once the
ingest's unit test passed. The draws took no line of the register file's new
registers, which ``draw.py`` counts in the control unit.

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Fault
     - Test
     - Result
   * - m53
     - ``kk_ch_suppress.sv`` 44
     - ``&&`` to ``||`` in the candidate test at the length byte
     - ingest_buf
     - killed
   * - m54
     - ``kk_ch_suppress.sv`` 51
     - ``==`` to ``!=`` in the slot of a kept header byte
     - ingest_buf
     - killed
   * - m55
     - ``kk_ch_suppress.sv`` 49
     - ``<`` to ``<=`` in the count of kept header bytes
     - ingest_buf
     - killed
   * - m56
     - ``kk_ch_ingest.sv`` 609
     - ``-`` to ``+`` in the count of committed words still queued at a
       roll-back
     - ingest_buf
     - killed
   * - m57
     - ``kk_ch_suppress.sv`` 47
     - the non-zero flag set at the length byte
     - ingest_buf
     - killed
   * - m58
     - ``kk_ch_ingest.sv`` 151
     - ``==`` to ``!=`` in the CRC match of the last byte
     - ingest_buf
     - killed

Rows m59 to m66 cover the clock-phase monitor, drawn with ``draw.py --units
clk_mon --add-control 4 --add-data 4`` once its top-level tests passed. The
monitor has no unit testbench, so each row names the top-level test that
exercises its line, chosen before the first run. m61 survived that run,
because no test put the locked offset exactly 36 bits from the reference, and
``clkmon_offset`` was given that case.

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Fault
     - Test
     - Result
   * - m59
     - ``kk_clk_mon.sv`` 73
     - the edge enable of the reset configuration set
     - ``clkmon_resets``
     - killed
   * - m60
     - ``kk_clk_mon.sv`` 408
     - ``&&`` to ``||`` in the edge alarm's test of a good edge
     - ``clkmon_drift``
     - killed
   * - m61
     - ``kk_clk_mon.sv`` 349
     - ``>=`` to ``>`` in the wrap of the offset difference
     - ``clkmon_offset``
     - killed after the wrap case was added
   * - m62
     - ``kk_clk_mon.sv`` 429
     - ``||`` to ``&&`` in the clock alarm flag
     - ``clkmon_drift``
     - killed
   * - m63
     - ``kk_clk_mon.sv`` 346
     - the sign bit of the widened offset reference set
     - ``clkmon_offset``
     - killed
   * - m64
     - ``kk_clk_mon.sv`` 235
     - ``==`` to ``!=`` in the missing-edge test
     - ``clkmon_faults``
     - killed
   * - m65
     - ``kk_clk_mon.sv`` 244
     - the judged flag set at a missing edge
     - ``clkmon_faults``
     - killed
   * - m66
     - ``kk_clk_mon_hist.sv`` 59
     - ``-`` to ``+`` in the last frame of a window
     - ``clkmon_windows``
     - killed

Rows m67 to m72 cover the configuration broadcast. They were drawn with
``draw.py --changed-since 70e5efa``, the revision before its RTL, four from
``--units fe_bcast --add-control 2 --add-data 2`` and two from ``--units
control --add-control 1 --add-data 1``, whose pool held the changed lines of
the register file and the broadcast's register block. The unit has no
testbench of its own, so its rows name top-level tests, chosen before the
first run. m68 survived and is proved equivalent, because the four-bit
decision cycle wraps modulo 16 and subtracting 8 gives the same value as
adding it. m69 survived ``seu_counters`` and ``seu_campaign_short``, because
neither upsets one copy of the broadcast's frame-phase or idle-time counter and
then reads the broadcast's disagreement counter. ``bcast_seu`` does both and
kills it in both simulators, so the unit is in the CI list of ``make
mutants``, whose run of m67 to m72 in the team simulator killed five and
proved m68 equivalent.

m13, waived since it was drawn because the agent never reads the response data
of a write, is killed in release 1.5 by the control unit test. A write that
the broadcast refuses is answered with a non-zero status, the register file's
assertion ``a_error_reads_zero`` requires zero read data with it, and the
fault returns the register's value. Its row is no longer waived, which leaves
m09 as the one waived row.

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Fault
     - Test
     - Result
   * - m67
     - ``kk_fe_bcast.sv`` 198
     - ``==`` to ``!=`` in the sent pulse
     - ``bcast_start``
     - killed
   * - m68
     - ``kk_fe_bcast.sv`` 122
     - ``+`` to ``-`` in the decision cycle of launch cycles 0 and 1
     - ``bcast_launch``
     - proved equivalent
   * - m69
     - ``kk_fe_bcast.sv`` 311
     - ``||`` to ``&&`` between the phase and idle-time disagreements
     - ``bcast_seu``
     - killed
   * - m70
     - ``kk_fe_bcast.sv`` 106
     - frame-phase counter made saturating
     - ``bcast_launch``
     - killed
   * - m71
     - ``kk_regfile_bcast.sv`` 100
     - ``==`` to ``!=`` in the clamp of a zero length
     - control
     - killed
   * - m72
     - ``kk_regfile_bcast.sv`` 205
     - ``&&`` to ``||`` in the start pulse
     - control
     - killed

Measured results
----------------

The figures below were measured by the make targets named, at seed 1 unless
stated, on the release given. Release 1.5 means its final design, on which
each of these tests was run again with the team simulator unless Verilator is
named (see What was run). A figure of an earlier release was not read again
on release 1.5, although its test passes there (see the known issues). The
top-level figures include the ten-cycle output latency of the fast commands.

.. list-table::
   :header-rows: 1
   :widths: 20 16 36 18 10

   * - Target
     - Required
     - Measured
     - Make target
     - Release
   * - Lock from any offset
     - within 10 frames
     - 8.11 frames worst over all 72 offsets (4.11 with a lock count of 4,
       release 1.0)
     - ``make test TEST=dl_aligner``
     - 1.5
   * - Lock at the top level
     - within 10 frames
     - 9.6 frames (5.6 on the thresholds build, release 1.0)
     - ``make test TEST=e2e_one_channel``
     - 1.5
   * - Relock after a bit slip
     - within 20 frames
     - 10.11 frames worst over slips of 1 to 71 bits (10.22 in Verilator,
       10.33 at seed 2)
     - ``make test TEST=dl_aligner``
     - 1.5
   * - Relock at the top level
     - within 20 frames
     - 10.4 frames (``aligner_slip``), 12.2 frames (``fc_relock``)
     - ``make test TEST=aligner_slip``, ``make test TEST=fc_relock``
     - 1.5
   * - No unlock at a bit error rate of 1e-3, top level
     - 0 in 200,000 frames
     - 0 in 200,000 frames, 5,799,299 checks passed, in Verilator
     - ``make test TEST=ber SIM=verilator``
     - 1.5
   * - No unlock at a bit error rate of 1e-3, aligner alone
     - 0 in 200,000 frames
     - 0 in 200,000 frames
     - ``make test TEST=dl_aligner``
     - 1.5
   * - Fast-command latency across relocks
     - identical across 100
     - spread 0 across 104 relocks
     - ``make test TEST=fc_relock``
     - 1.5
   * - Channel-data share, all channels backlogged, status at its default
     - at least 97%
     - 97.58%
     - ``make test TEST=efficiency``
     - 1.5
   * - Channel-data share at 32-byte bursts
     - no idle fill, and at least 90.43% (header bound 91.43% less one point)
     - 91.11%, no idle fill (91.11% to 91.13% at seeds 2 to 4, release 1.0)
     - ``make test TEST=burst32``
     - 1.5
   * - Channel-data share at 64-byte bursts
     - no idle fill, and at least 94.52% (header bound 95.52% less one point)
     - 95.33%, no idle fill
     - ``make test TEST=burst64``
     - 1.5
   * - Packets lost to a damaged staging-ring record
     - exactly the packets with a byte in the record
     - as predicted in every run. At seed 1, 1 packet (189 B and 150 B) for
       each of 2 records at 128-byte bursts, and 1.4 packets (94.4 B) on
       average and at most 2 over 5 records at 32-byte bursts. At seeds 1 to 3
       on the default and 8-channel builds on release 1.1, 1.0 to 3.0 packets,
       where the design before the forced start flag lost 5 packets (596 B)
       for the first record of seed 1
     - ``make test TEST=ded_ring``, ``make test TEST=ded_ring_burst32``
     - 1.5 (seed 1), 1.1
   * - Upsets without a changed frame or fast command
     - 5,000
     - 5,500 upsets in 5,000 events at each of seeds 1 to 3, over all 2,139
       sites, under every feature's traffic (see Upset campaign), every frame,
       fast command, alarm change, configuration line, receiver byte and
       monitor read as predicted, in Verilator
     - ``make test TEST=seu_campaign UPSETS=5000 SEED=n``
     - 1.5
   * - Line and branch coverage
     - 90% each
     - lines 99.4% (98.6% before exclusions, 2400 of 2433), branches 99.8%
       (836 of 838 before exclusions), 64 of 64 cover points hit, over the
       unit tests, the default build's top-level tests and
       ``clkmon_window_max``
     - ``make coverage``
     - 1.5
   * - Check unit decoding, latency and counters
     - bounded distance in both codes, fixed latency
     - every single-symbol error, 2,000 frames a code within t and beyond,
       every counter and status field in every cycle against an independent
       reference, counts at 54 cycles after word 0, 2,699,605 checks
     - ``make test TEST=up_check``
     - 1.5
   * - Check unit lock bound
     - as specified
     - locked in cycle t1 + 28 after four exact headers from t1, unbounded
     - ``make formal`` (``up_find:lock``)
     - 1.5
   * - Planted faults
     - 30, at most two waived
     - 72 faults: 66 killed, 1 waived (``m09``), 5 proved equivalent
       (``m33``, ``m39``, ``m43``, ``m44``, ``m68``), no survivor, in 410 s
       of wall time and 515 s of processor time on two jobs beside the other
       CI steps on eight cores
     - ``make mutants``
     - 1.5
   * - Clock at the slow corner, full size before layout
     - 360 MHz
     - worst setup slack +39.1 ps with an ideal clock, in the staging
       engine's damage flag, and +33 ps with the estimated clock tree and
       wires (331,332 cells, 64,118 registers), the same in ``make synth``
       and in the synthesis inside ``make pnr``. Earlier syntheses put the
       staging path at +48.8 ps and +5.8 ps (versions of release 1.3 with
       earlier ingests), +35.7 ps (release 1.3), +49.7 ps (release 1.4), and
       +7.8 ps and +70.5 ps (release 1.5 before the register file split and
       the decoder's single-process registers)
     - ``make synth``, ``make pnr``
     - 1.5
   * - Clock at both corners after layout, every net routed, no router
       violation, every routed netlist equal to its RTL
     - 360 MHz
     - all sixteen units at the default size, worst setup +72.0 ps
       (``kk_buf_mgr``, slow corner), worst hold +1.8 ps (``kk_fc_timing``,
       slow corner)
     - ``make pnr``
     - 1.5
   * - Netlist from unknown state
     - one top-level test, every control output known after reset
     - ``ded_short`` passes on the full netlist, every output known in 2,702
       of 2,702 cycles
     - ``make pnr``
     - 1.5

CI time
-------

``.ci/run`` starts ``make formal`` and ``make mutants`` first, each in a
process group of its own, and runs lint, the model's tests, ``make test``,
``make elab`` and ``make coverage`` beside them. From four cores on, the proofs
take half the cores and the planted faults a quarter. On two or three cores
each side step takes one job, so the steps in sequence keep at least half the
machine, and their stretches of one busy job (the model's tests, the long
single builds) are filled by proofs and planted faults instead of leaving a
core idle after the side steps have ended. Proofs still running when ``make
coverage`` ends take every core from then on (``formal/run.py --later-jobs``
with a marker file that ``.ci/run`` writes). The whole run cannot end before
its processor time over the cores found, and this packing aims at that floor.
On eight cores the proofs take four jobs and the planted faults two. The side
steps' logs are printed at the end, and their results decide the run like any
other step. Each step prints its time on the clock and its processor time.

The two simulators share the top-level tests of the CI list as below. Every
test of the list runs in CI in one simulator or both, with all its frames and
checks, and lint still checks every shipped build in Verilator and slang.

.. list-table::
   :header-rows: 1

   * - Tests
     - ``make test``, team simulator
     - ``make coverage``, Verilator
   * - unit testbenches
     - all ten
     - all ten
   * - default build, without upsets
     - all
     - all
   * - default build, forcing upsets
     - none
     - all
   * - 8 channels with 512 B, 32 channels with 4 KiB, 13 channels with 2 KiB,
       thresholds
     - all
     - ``clkmon_window_max`` alone

The tests that force upsets run in Verilator, which the requirements name for
injecting them, on the default build with the upset sites. The tests of the
other builds run in the team simulator and need no Verilator build, except the
one test that ``make coverage`` keeps for its cover point (see Coverage).

Lint builds its five builds side by side. Verilator takes nearly all of its
time, because its lint runs the whole conversion without writing a model. In
``make lint`` on two shared cores during release 1.4, the default build took 29
s of processor time in Verilator with its optimizations and 16 s at ``-O0``,
against under 1 s for slang and 3.5 s for the upset-site list, so lint runs
Verilator at ``-O0``. The five builds differ in their defines, so none can
reuse another's elaboration.

The unit testbenches build and run side by
side, each C++ compile taking its job slots from the calling make, and ``make
coverage`` runs the unit and top-level tests together. The top-level runner
shares make's job slots between Verilator builds, model runs and simulations,
and starts each test when its build is ready, longest first. ``JOBS=n`` limits
every step to n jobs.

``make coverage`` compiles the default build twice: once with the upset sites
for the tests that force upsets, and once without them for the plain tests,
which ran about twice as long on the build with the sites (``all_channels`` 71
to 90 s against 33 to 34 s on release 1.3). The model's vectors are kept under
a hash of the test's options, the model's sources and the upset plan, so ``make
coverage`` reuses those that ``make test`` wrote for the plain tests instead of
running the model again. The upset tests' vectors are written in ``make
coverage``, because ``make test`` no longer runs those tests. The runner prints
the processor time of each model run, build and simulation. The generated C++
is compiled at ``-O1``, and the two files of the upset build over 4 MB, which
hold the force and release cases, at ``-O0``. Verilator's run-time library is
compiled once per ``make coverage``, with the options of the unit builds, into
``build/coverage/runtime``, and every coverage build links those objects
instead of compiling the library again. Each simulator run in ``make test`` and
``make mutants`` is held to one thread, because the runs already go side by
side, one to a job slot.

The compile options were chosen during release 1.1 from the processor time
(user and system) of the coverage build of the default configuration with
upset sites, its C++
compiled on one or two cores of the shared machine, and from the run time of
the top-level tests on the resulting simulator:

.. list-table::
   :header-rows: 1

   * - Part of the build or run
     - ``-Os``
     - ``-O1``
     - ``-O0``
   * - C++ compile, all files
     - 1120 s
     - 486 s
     - 212 s
   * - the largest force file (16.5 MB)
     - 189 s
     - 94 s
     - 31 s
   * - the file of the longest combinational function (15,000 lines)
     - 105 s
     - 5 s
     - 3 s
   * - ``all_channels`` simulation
     - 36.7 s
     - 32.9 s
     - 168.9 s
   * - ``efficiency`` simulation
     - 53.9 s
     - 52.5 s
     - not run to the end

Verilator itself took 36 s. At ``-O0`` the simulation takes four to five times
as long, so only the force files, which run once per upset, are compiled so.
The build as chosen then takes about 400 s of processor time (the ``-O1`` times
with the two force files at ``-O0``), against about 850 s with the force files
alone at ``-O0`` and the rest at ``-Os``. In the clean-clone run of release 1.1
it took about 445 s. The unit testbenches are compiled at ``-O1`` as well,
except the generated files over 4 MB of the readout unit. On release 1.4, one
of them (14 MB) held the testbench's initial process as a single function,
which took 243 s of processor time at ``-O1`` and 27 s at ``-O0``. With that
file at ``-O0`` the unit's compile fell from 282 s to 82 s, its run took 22.0 s
against 21.6 s, and its coverage data were the same byte for byte (measured as
the tables below). The ingest and buffer unit also had two such files (8 and 10
MB), but compiling them at ``-O0`` saved nothing (617 s against 618 s for the
unit). They held the unrolled channel loops of its testbench and are no longer
generated (see below).

In the team simulator every test compiles the design of its build again, about
2.3 s of processor time for the default build against 8 to 50 s for the test on
release 1.4. The simulator can keep a compiled design for later runs, but not
under the random start state that every test uses, so the compile is not shared
(the team tools' notes give the details).

The figures below are the processor time (user and system) of each part of
``make test`` and ``make coverage`` on release 1.3, as the top-level runner and
the unit rule print it. Both targets were run on three cores of the shared
machine (``taskset -c 0-2``, ``JOBS=3``) while other work used the remaining
cores. ``make coverage`` shared its three cores with a second coverage run and
single test builds, so its clock times are not given and its processor times
are somewhat high.

On release 1.3, ``make test`` compiled and ran every top-level test in the team
simulator, and the model wrote the vectors that ``make coverage`` reused:

.. list-table::
   :header-rows: 1

   * - Build
     - Tests
     - Simulation, all tests
     - Simulation, one test
     - Model runs
   * - default
     - 52
     - 663 s
     - 8 to 28 s
     - 152 s
   * - default with upset sites
     - 5
     - 231 s
     - 43 to 50 s
     - 18 s
   * - small
     - 7
     - 80 s
     - 9 to 14 s
     - 20 s
   * - large
     - 7
     - 103 s
     - 10 to 19 s
     - 21 s
   * - odd
     - 4
     - 60 s
     - 11 to 17 s
     - 11 s
   * - thresholds
     - 2
     - 27 s
     - 12 to 15 s
     - 4 s

The upset tests' figures include the first pass that draws the upset plan. The
ten unit testbenches took about 130 s in the team simulator together, the
difference between the step's processor time (1,551 s) and the runner's sum.

On release 1.3, ``make coverage`` had one Verilator build of every
configuration and two of the default configuration, each serving the tests
listed against it. The C++
compile took 16 to 44 s longer while each build compiled Verilator's run-time
library itself (about 20 s for the library alone). The run with the library in
every build was stopped after three builds, to leave the cores to the other:

.. list-table::
   :header-rows: 1

   * - Build
     - Tests
     - Verilator
     - C++, library in the build
     - C++, library shared
   * - default
     - 52
     - 36 s
     - 314 s
     - 280 s
   * - default with upset sites
     - 5
     - 79 s
     - 537 s
     - 493 s
   * - small
     - 7
     - 20 s
     - not measured
     - 156 s
   * - large
     - 7
     - 43 s
     - 347 s
     - 331 s
   * - odd
     - 4
     - 25 s
     - not measured
     - 200 s
   * - thresholds
     - 2
     - 37 s
     - not measured
     - 265 s

Simulation of the tests on the coverage builds, with coverage counting:

.. list-table::
   :header-rows: 1

   * - Build
     - Tests
     - All tests
     - One test
   * - default
     - 52
     - 935 s
     - 4 to 153 s
   * - default with upset sites
     - 5
     - 301 s
     - 41 to 75 s
   * - small
     - 7
     - 71 s
     - 5 to 19 s
   * - large
     - 7
     - 148 s
     - 6 to 41 s
   * - odd
     - 4
     - 63 s
     - 9 to 22 s
   * - thresholds
     - 2
     - 93 s
     - 28 to 65 s

Every build stays at ``-O1``. Even the build that serves the fewest tests
repays it: the thresholds build compiled in 265 s and its two tests ran 93 s,
while ``-O0`` takes less than half the compile time and four to five times the
run time (see the table above). With the library shared, ``make coverage``
reported lines 99.5%, branches 99.7% and 32 of 32 cover points, as before.

The unit testbenches in ``make coverage`` on release 1.4, with the run-time
library shared (the readout unit built and run alone, with its large files at
``-O0``):

.. list-table::
   :header-rows: 1

   * - Unit
     - Verilator
     - C++
     - Simulation
   * - ``up_check``
     - 5 s
     - 46 s
     - 44 s
   * - ``ingest_buf``
     - 68 s
     - 618 s
     - 257 s
   * - ``prim``
     - 0.8 s
     - 24 s
     - 0.6 s
   * - ``up_encoder``
     - 2 s
     - 38 s
     - 0.4 s
   * - ``up_framer``
     - 0.9 s
     - 31 s
     - 7 s
   * - ``readout``
     - 9 s
     - 82 s
     - 22 s
   * - ``dl_aligner``
     - 3 s
     - 39 s
     - 20 s
   * - ``dl_decoder``
     - 2 s
     - 31 s
     - 0.4 s
   * - ``control``
     - 12 s
     - 170 s
     - 333 s
   * - ``sram_rows``
     - 0.2 s
     - 3 s
     - 0.0 s

Since release 1.5, the ingest and buffer unit and the control unit are
verilated with ``--unroll-stmts 64`` (``UNIT_VERILATOR_<unit>`` in the
Makefile), so that loops with larger bodies stay loops. The ingest testbench
runs three plans, one harness instance each with 24, 32 and 8 channels, and its
per-cycle functions and scenario tasks loop over every channel. Verilator
unrolled these loops wherever the functions were inlined, so the initial
processes of the three plans became functions of 42,000, 98,000 and 125,000
lines, and the unit's generated C++ came to 142 MB. Most of what is left is the
design itself (64 channel ingests and three buffer managers, each with its
coverage points). The inlining itself stays, because Verilator refuses
``no_inline`` for tasks. With the option the control testbench, which runs its
reference model in every cycle, also simulated in half the time (145 s against
75 s for the same cycles in the coverage build). The coverage of the RTL
reached by both units was the same line for line before and after, compared
with ``verilator_coverage``. The only new points are four of the SEC-DED
package's check function, now a loop at run time rather than folded away, and
all four are reached.

The control testbench spent 594,000 of its 834,000 cycles in
``status_number_wrap``, which waited 66,000 frames at the 64-frame status
interval for the 16-bit frame number to wrap. The frame number comes from the
testbench's stand-in for the code schedule, so the test now moves it, with the
model's copy, to 8,536 frames before the wrap and waits 17,000 frames. Its
checks are those of before, with at least 260 status messages required instead
of 1,000, which still spans a wrap of the sequence number. Setting the start
frame far from the wrap makes the test fail, as it should. Both units passed
every check before and after (Verilator, seed 1). The ingest testbench ran
12,922,807 checks each time, and the control testbench passed 37 of 37 tests,
its per-cycle checks falling from 40,940,347 to 19,721,996 with its cycles.

The figures below, of release 1.5, are processor time (user and system). The
coverage builds were made by ``make -j 3 unit-<unit>`` with the options of
``make coverage-units`` except the shared run-time library, the plain builds by
``make -j 3 test TEST=<unit> SIM=verilator`` and the team simulator's runs by
``make test TEST=<unit>``, all on six cores (``taskset -c 2-7``, ``JOBS=3``).
Most builds ran two at a time, while other CI work used the same cores, so the
figures vary by about 20%. The plain ingest build simulated more slowly with
its loops rolled, 68 s against 89 s when the two simulators were run side by
side, which its compile repays several times over.

.. list-table::
   :header-rows: 1

   * - Unit and build
     - Step
     - Before
     - After
   * - ``ingest_buf``, coverage
     - generated C++
     - 142 MB
     - 62 MB
   * -
     - Verilator
     - 53 s
     - 27 s
   * -
     - C++ compile
     - 488 s
     - 283 s
   * -
     - simulation
     - 165 s
     - 100 s
   * - ``ingest_buf``, plain
     - generated C++
     - 138 MB
     - 50 MB
   * -
     - Verilator
     - 73 s
     - 26 s
   * -
     - C++ compile
     - 389 s
     - 203 s
   * -
     - simulation
     - 56 s
     - 87 s
   * - ``ingest_buf``, team simulator
     - simulation
     - 33 s
     - 31 s
   * - ``control``, coverage
     - generated C++
     - 29 MB
     - 18 MB
   * -
     - Verilator
     - 9 s
     - 7 s
   * -
     - C++ compile
     - 160 s
     - 108 s
   * -
     - simulation
     - 237 s
     - 55 s
   * - ``control``, plain
     - generated C++
     - 27 MB
     - 17 MB
   * -
     - Verilator
     - 13 s
     - 7 s
   * -
     - C++ compile
     - 153 s
     - 103 s
   * -
     - simulation
     - 98 s
     - 57 s
   * - ``control``, team simulator
     - simulation
     - 20 s
     - 13 s

Two long stretches of the control testbench remain. The counter saturation
test takes 65,600 cycles to step a counter to 0xFFFF, and the bunch counter
test waits a full orbit of 3,564 frames, because the orbit length is a build
parameter.

During release 1.4, Clang 19 (Debian's ``clang-19``) was tried in place of g++
12 at the same ``-O1`` and left out. It reads Verilator's coroutines only in
C++20 (``CFG_CXXFLAGS_STD=-std=gnu++20`` with ``CFG_CXXFLAGS_COROUTINES``
empty) and its precompiled header only through ``-include-pch``. The two
compilers were compared on three cores of the shared machine (``taskset -c
2-4``, ``JOBS=3``), each with its own run-time library from ``make
coverage-runtime``. The top-level builds were made by ``dv/tests/run.py`` with
the options of ``make coverage-top``, one test at a time, and the units by the
``unit-%`` rule with the options of ``make coverage-units``. The g++ runs up to
the compile of the control unit came first and alone. The other runs overlapped
each other, up to nine processes on the three cores, so their processor times
are somewhat high. Processor time is user and system:

.. list-table::
   :header-rows: 1

   * - Build or run
     - g++ 12
     - clang 19
   * - default coverage build, C++
     - 319 s
     - 284 s
   * - ``all_channels`` simulation
     - 33 s
     - 27 s
   * - ``efficiency`` simulation
     - 53 s
     - 42 s
   * - ``ingest_buf`` unit, C++
     - 702 s
     - 736 s
   * - ``ingest_buf`` unit, simulation
     - 257 s
     - 272 s
   * - ``control`` unit, C++
     - 174 s
     - 246 s
   * - ``control`` unit, simulation
     - 352 s
     - 268 s
   * - upset build, each of the two force files at ``-O0``
     - about 40 s
     - about 370 s
   * - upset build, C++
     - 657 s
     - 1271 s
   * - ``seu_counters`` simulation on the upset build
     - 41 s
     - 52 s

Clang compiled the default build 11% faster and ran its tests about a fifth
faster, but it took nine times as long as g++ over each of the two force files
of the upset build at ``-O0``, so that build cost about 600 s more. The
units compiled no faster, and of their runs only the control unit's was
faster. Over what CI builds and runs clang would save nothing, so g++
stays. The coverage data of every test and unit above,
merged by ``verilator_coverage``, were the same byte for byte from both
compilers.

During release 1.4, two Verilator options were tried on the small build and
left out. With
``--inline-mult 1`` Verilator wrote the same code as by default, a design
flattened into one class. With ``-fno-inline`` the modules kept classes of
their own, and the generated C++ fell from 36.1 to 28.4 MB, but in 779 files
instead of 51, whose compile took 468 s of processor time against 156 s for
the flattened small build.

Run to the end, the 30 planted faults of release 1.0 took 528 s of processor
time on one core in the team simulator, most of it in the six faults of the
ingest and buffer unit, whose testbench reports every failing cycle. Each
fault's run now ends at its first error.

In the team simulator a fault's time is nearly all simulation: a unit testbench
compiles in under a second, and a second run of an unchanged design from the
simulator's cache saved nothing (``tb_up_framer``, 5.7 s and 8.3 s of processor
time on two loaded cores). The faults of the control unit take the longest, as
its test alone runs for about 30 s of processor time. The model step of the
encoder and check-unit tests (``rs_ref.py`` and ``check_ref.py``, about 15 s
and 13 s of processor time) depends on the model and the seed alone, so ``make
mutants`` runs it once per unit test in the unfaulted tree, and every faulted
copy runs its whole test on those files instead of writing them again. During
release 1.4, ``make mutants JOBS=2`` on two cores of the shared machine
(``taskset -c 3-4``) took 1,044 s of processor time before this change, beside
``make formal JOBS=2`` and single proof tasks on the same cores, and 874 s
after it, beside lint and single proof tasks. Both runs killed 52 of the 58
faults, with two waived and four proved equivalent.

During release 1.4, ``make lint`` took 133 s of processor time on the same
two cores before
Verilator's optimizations were turned off for lint, and 77 s after, with every
build clean in both. A combinational loop planted on an unused net was
reported with ``-O0`` and not without it, because the optimizations remove the
net before the loop check.

The runs of release 1.2 below were made on clean clones with an empty home
folder, two at a time on the shared eight-core machine. One was restricted to
cores 0 and 1 with ``taskset -c 0,1`` and one to cores 2 to 7, while layouts
and simulations of that release ran on cores 2 to 7 as well. The clock times
are therefore longer than on a quiet machine, and the processor times somewhat
longer too. Both runs are of the design before its last two changes, which
replaced a delay range in one check-unit assertion by a history and the check
unit's one-bit descrambler and PRBS blocks by whole vectors, without changing
its logic. In the team simulator those changes took a top-level test of 10,800
cycles (``all_channels``) from about 12 s to about 8 s on a quiet machine,
against about 6 s without the check unit.

.. list-table::
   :header-rows: 1

   * - Step
     - Six cores, clock
     - Six cores, processor time
     - Two cores, clock
   * - ``make formal`` (63 tasks, beside the steps below)
     - 924 s
     - 2428 s
     - 1406 s
   * - ``make lint``
     - 52 s
     - 143 s
     - 774 s
   * - model tests
     - 83 s
     - 83 s
     - 358 s
   * - ``make test``
     - 668 s
     - 1728 s
     - 1235 s
   * - ``make elab``
     - 2 s
     - 2 s
     - 2 s
   * - ``make coverage`` (lines 99.5%, branches 99.7%, 32 of 32 cover
       points)
     - 1389 s
     - 6141 s
     - 3528 s
   * - ``make mutants`` (46 faults)
     - 222 s
     - 873 s
     - 506 s
   * - whole run
     - 2419 s (40 minutes)
     - 11,398 s
     - 6405 s (107 minutes)

Both runs passed, the two-core one inside the two-hour limit of CI. On two
cores the proofs took most of both cores for the first 23 minutes, which is why
lint and the model tests took far longer than their processor time. The check
unit raised the processor time of the run from 8007 s to about 11,400 s: the
proofs by about 700 s, the planted faults by about 380 s, and ``make test`` and
``make coverage`` by about 2,200 s, most of it because every top-level test
simulates the unit even while it is idle. The two-core time misses the aim of
75 minutes, which the known issues list.

The final design of release 1.2 was run once more on six cores (``taskset -c
2-7``), beside a ``make pnr`` on the same cores, and passed in 2991 s: lint 58
s, the model tests 57 s, ``make test`` 756 s, ``make elab`` 5 s, ``make
coverage`` 1825 s (lines 99.5%, branches 99.7%, 32 of 32 cover points) and
``make mutants`` 287 s, with ``make formal`` (992 s) beside them. Its processor
times (13,147 s in all) were inflated by the layouts on the same cores and are
not compared with the run above. No run of the final design of release 1.2 was
made on two cores or on eight.

Release 1.3 was run once on a clean clone with an empty home folder, on five
cores of the shared machine (``taskset -c 0-4``), beside a ``make pnr`` on the
other three, one commit before its last (which only adds the check on waived
rows to ``make mutants``). It passed in 2603 s with 12,028 s of processor time:
lint 165 s, the model's tests 101 s, ``make test`` 1042 s (1,831 s of processor
time), ``make elab`` 2 s, ``make coverage`` 1290 s (5,508 s, with lines 99.5%,
branches 99.7% and 32 of 32 cover points), with ``make formal`` (1138 s, 3,160
s, 66 tasks) and ``make mutants`` (1063 s, 1,269 s, 58 faults on one job)
beside them. A later run of release 1.3 on two cores (``taskset -c 0,1``),
beside a run on the other six, passed in 70 min 9 s: lint 953 s, the model's
tests 407 s, ``make test`` 1,049 s and ``make coverage`` 1,788 s, with ``make
formal`` (1,971 s) and ``make mutants`` (1,292 s) beside them. The six-core run
passed in 30 min 13 s with 9,760 s of processor time.

Release 1.4 changed the packing of the side steps, the proof engines, lint and
the planted faults' model step as described above, and added the clock-phase
monitor, its eight top-level tests and eight planted faults, and the tests of
back-to-back core resets and of the watchdog's core reset. A first two-core run
of the design before the clock-phase monitor (``taskset -c 0,1``, while other
work kept the remaining six cores busy) took lint 123 s, the model's tests
75 s and ``make test`` 2,073 s, with ``make formal`` ending after 2,993 s and
``make mutants`` after 1,437 s, and was stopped 60 minutes in, during the
builds of ``make coverage``. The final design was then run on clean clones
with an empty home folder, on six cores and on two at the same time, at
commit 23cca25. The commits after it run the model's two checks of
captured frames through one function, time the shadow loads of the control
testbench with one task, share one placement of reads between two upset
scenarios, drop an unused lint waiver of the monitored-clock synchronizer and
give these figures. The tests they touch (``control`` in both simulators,
``ded_ring``, ``clkmon_drift``, ``clkmon_dither``, ``check_seu`` and
``clkmon_seu`` in the team simulator), lint, elab, the model's tests and
``clk_mon:spacing`` were run again on them and passed.

.. list-table::
   :header-rows: 1

   * - Step
     - Six cores, clock
     - Six cores, processor time
     - Two cores, clock
   * - ``make lint``
     - 32 s
     - 80 s
     - 481 s
   * - model tests
     - 47 s
     - 47 s
     - 492 s
   * - ``make test``
     - 874 s
     - 2,098 s
     - 1,732 s
   * - ``make elab``
     - 2 s
     - 2 s
     - 2 s
   * - ``make coverage`` (lines 99.6%, branches 99.7%, 50 of 50 cover points)
     - 1,483 s
     - 7,758 s
     - 3,200 s
   * - ``make formal`` (68 tasks, beside the steps above)
     - 924 s
     - 2,367 s
     - 2,594 s
   * - ``make mutants`` (66 faults, beside the steps above)
     - 704 s
     - 1,000 s
     - 1,308 s
   * - whole run
     - 2,439 s (41 minutes)
     - 13,350 s
     - 5,909 s (98 minutes)

On two cores the sequential steps share the machine with the proofs and the
planted faults from the start, so lint and the model's tests take far longer
than their processor time, and the run cannot end before its processor time
over two. The two-core run used 11,770 s of processor time (``make coverage``
6,380 s, ``make formal`` 2,295 s, ``make test`` 1,745 s, ``make mutants`` 1,193
s, lint and the model's tests 155 s) and ended 24 s after that floor, so the
packing leaves no core idle and only less processor time can shorten it. The
six-core run overlapped its first 31 minutes. The saving of the changes above
(about 300 s in the proofs, 170 s in the planted faults, 56 s in lint and 500
to 650 s in the coverage builds) is smaller than what the release added. The
clock-phase monitor alone grew the generated C++ of the default coverage build
from 64 MB to 81 MB, and its C++ compile took 492 s of processor time in the
six-core run against 280 to 320 s before (measured on loaded cores in both
cases). The two-core time therefore misses the aim of 75 minutes, which the
known issues list with these figures. No run was made on eight cores.

Release 1.5 split the top-level tests between the simulators as in the table
at the top of this section, kept the loops of the ingest and control unit
testbenches rolled in Verilator, shortened the control unit's status wrap
test, and added the configuration broadcast with seven top-level tests, a
check of every ``fe_cfg_o`` line in every top-level test, a proof of three
tasks and six planted faults. Before the broadcast, at commit f330d6c, a
clean clone with an empty home folder passed on two cores (``taskset -c 0,1``,
while other work kept the remaining six cores busy) in 3,390 s (56.5 minutes)
with 6,763 s of processor time. The final design was then run on clean clones
with an empty home folder, on six cores and on two at the same time, at commit
013c188. The commits after it change documents and the status of planted
fault m13 (see Planted faults), which both runs already counted as killed.

.. list-table::
   :header-rows: 1

   * - Step
     - Six cores, clock
     - Six cores, processor time
     - Two cores, clock
     - Two cores, processor time
   * - ``make lint``
     - 29 s
     - 70 s
     - 417 s
     - 81 s
   * - model tests
     - 42 s
     - 42 s
     - 376 s
     - 44 s
   * - ``make test``
     - 674 s
     - 1,642 s
     - 1,432 s
     - 1,629 s
   * - ``make elab``
     - 1 s
     - 2 s
     - 2 s
     - 1 s
   * - ``make coverage`` (lines 99.4%, branches 99.8%, 64 of 64 cover points)
     - 563 s
     - 3,287 s
     - 1,499 s
     - 2,980 s
   * - ``make formal`` (71 tasks, beside the steps above)
     - 751 s
     - 1,917 s
     - 2,240 s
     - 1,951 s
   * - ``make mutants`` (72 faults, beside the steps above)
     - 509 s
     - 748 s
     - 786 s
     - 751 s
   * - whole run
     - 1,310 s (22 minutes)
     - 7,707 s
     - 3,727 s (62 minutes)
     - 7,438 s

The two-core run ended 8 s after its processor time over two, inside the aim
of 75 minutes, and the six-core run inside the aim of about half an hour on
eight cores. Against release 1.4 on two cores, ``make coverage`` fell from
6,380 s to 2,980 s of processor time and ``make test`` from 1,745 s to
1,629 s, although it now runs the broadcast's tests and checks the lines in
every test. Between the two-core runs before and after the broadcast the
processor time grew by 675 s. No run was made on eight cores.

The final design of release 1.5, with the register file split, the decoder's
single-process registers, the campaign's full traffic in
``seu_campaign_short`` and the three new broadcast tests, was run on clean
clones with an empty home folder twice. On two cores (``taskset -c 0,1``, at
commit 8e9b120, which differs from the release only in how two broadcast
scenarios place their holds and in documents) it ran while the other six
cores took the release figures, layout and proofs. On all eight cores (at
commit 0127f7e, whose code is that of the release) it ran beside two proof
tasks of the long run, which kept two cores busy throughout.

.. list-table::
   :header-rows: 1

   * - Step
     - Eight cores, clock
     - Eight cores, processor time
     - Two cores, clock
     - Two cores, processor time
   * - ``make lint``
     - 37 s
     - 59 s
     - 250 s
     - 76 s
   * - model tests
     - 45 s
     - 44 s
     - 212 s
     - 46 s
   * - ``make test``
     - 446 s
     - 1,242 s
     - 1,433 s
     - 1,428 s
   * - ``make elab``
     - 2 s
     - 1 s
     - 1 s
     - 1 s
   * - ``make coverage`` (lines 99.4%, branches 99.8%, 64 of 64 cover points)
     - 494 s
     - 2,900 s
     - 1,388 s
     - 2,744 s
   * - ``make formal`` (71 tasks, beside the steps above)
     - 418 s
     - 1,294 s
     - 1,827 s
     - 1,557 s
   * - ``make mutants`` (72 faults, beside the steps above)
     - 410 s
     - 515 s
     - 839 s
     - 657 s
   * - whole run
     - 1,024 s (17 minutes)
     - 6,056 s
     - 3,286 s (55 minutes)
     - 6,511 s

Both runs are inside their aims, 75 minutes on two cores and about half an
hour on eight.

The split of the top-level tests between the simulators (see the table at the
top of this section) was measured during release 1.5, before the broadcast, by
``make coverage`` and ``make test`` on six cores of the shared machine
(``taskset -c 2-7``, ``JOBS=3`` each). The two ran at the same time, beside
other work that held the machine's load at 8 to 11, so their clock times are
long, and the model's vectors of each test were written by whichever run
reached it first. ``make coverage`` passed in 2,191 s with 3,802 s of processor
time: lines 99.6% (2246 of 2256), branches 99.7% (788 of 790) and 50 of 50
cover points, leaving uncovered only the ten lines of the two functions named
under Coverage. ``c_clkmon_window_max`` was hit by ``clkmon_window_max`` alone,
and every other cover point by a unit test or a test of the default build.
Processor time of its parts:

.. list-table::
   :header-rows: 1

   * - Build
     - Tests
     - Verilator
     - C++
     - Simulation, all tests
     - Simulation, one test
   * - default
     - 62
     - 41 s
     - 279 s
     - 715 s
     - 2 to 108 s
   * - default with upset sites
     - 6
     - 75 s
     - 445 s
     - 248 s
     - 32 to 48 s
   * - 8 channels with 512 B
     - 1
     - 20 s
     - 159 s
     - 117 s
     - 117 s
   * - unit testbenches
     - 10
     - 97 s
     - 923 s
     - 467 s
     - 0.0 to 224 s

``make test`` passed the ten unit testbenches and 85 top-level tests in the
team simulator in 1,475 s with 1,035 s of processor time. The unit
testbenches' simulations took 74 s. The top-level simulations took:

.. list-table::
   :header-rows: 1

   * - Build
     - Tests
     - Simulation, all tests
     - Simulation, one test
   * - default
     - 62
     - 626 s
     - 6 to 23 s
   * - 8 channels with 512 B
     - 8
     - 69 s
     - 6 to 19 s
   * - 32 channels with 4 KiB
     - 9
     - 98 s
     - 8 to 15 s
   * - 13 channels with 2 KiB
     - 4
     - 42 s
     - 7 to 13 s
   * - thresholds
     - 2
     - 25 s
     - 10 to 15 s

Run alone by name, ``make test TEST=seu_counters JOBS=3`` chose Verilator,
built the default build with the upset sites (without coverage) in 583 s of
clock time with 73 s of processor time in Verilator and 408 s in C++, and
passed with 14 s of simulation. The clean-clone runs of ``.ci/run`` on
release 1.5 described above were made with this split.

What was run
------------

On the final design of release 1.5, with the scheduler's configuration load
and the channel-reset marker count corrected (design review rows 93 and 94)
and the full-size slacks judged (row 95):

* ``.ci/run`` on clean clones with an empty home folder, with the model's
  counter cycles given in the last bullet, on all eight cores in 762 s and on two
  cores (``taskset``, nothing else on those two) in 3,381 s. Both passed with
  108 top-level tests, lines 99.4%, branches 99.8%, 64 of 64 cover points,
  71 proof tasks and 72 planted faults (66 killed, 1 waived, 5 proved
  equivalent). On two cores the proofs took 2,101 s, ``make coverage``
  1,996 s and the planted faults 812 s. An earlier run on eight cores,
  before the model's change, took 1,579 s.
* ``make test`` (ten of ten unit tests, 101 of 101 top-level tests) in the
  team simulator, ``make lint``, and the readout and ingest proofs of ``make
  formal``.
* ``make test TEST=seu_campaign UPSETS=5000`` at seeds 1, 2 and 3 in
  Verilator, each with 5,500 upsets in 5,000 events over all 2,139 sites.
* The whole ``make pnr`` (735 s, see the README's layout table), with
  full-size recovery slack of +2,265.1 ps. The configuration load condition
  was then wrapped over two lines, and the readout's routed netlist and the
  full-size netlist were proved equal to the wrapped RTL again.
* The new top-level tests ``prio_reset_shadow`` and
  ``channel_reset_commit`` with their variants, first on the RTL before the
  corrections, where each failed as its row of the design review gives, and
  then on the corrected RTL, where each passed. The readout unit testbench's
  new cases failed and passed in the same way in both simulators.
* The readout proof's new properties on the RTL before the corrections,
  where ``a_config_load`` and ``a_marker_count`` failed, and the synthesis
  of every unit with 1,888 ps of output delay between units (see the known
  issues, Paths through units), on the RTL before the corrections.

* The counting cycles of the counters, measured once on this design in
  Verilator at the counters' increment inputs. A probe module was added to a
  copy of the testbench for this and is not in the tree. Each event was
  compared with the t_last of its downlink frame, or with the length-byte
  cycle, in the model's run of the same test. The tests were
  ``sc_roundtrip``, ``sc_roundtrip_large``, ``slip_in_sc``, ``ber_short``,
  ``dl_prbs``, ``all_channels``, ``watchdog_boundary`` and
  ``core_reset_run_sc``.

  .. list-table::
     :header-rows: 1

     * - Counter
       - Events
       - Counted in
     * - ``DL_CORRECTED``
       - 304
       - t_last + 6
     * - ``DL_UNCORRECTABLE``
       - 16
       - t_last + 6
     * - ``DL_PRBS``
       - 8
       - t_last + 6
     * - ``SC_CRC``
       - 2
       - t_last + 7
     * - ``SC_ABORT``
       - 3
       - t_last + 7
     * - ``SC_DUPLICATE``
       - 2
       - t_last + 17 of the check word's frame
     * - ``SC_LOST``
       - 5
       - the cycle in which the message meets the full queue
     * - ``WATCHDOG``
       - 1
       - 9n + 1 for an event at enable n
     * - ``DROPPED``
       - 1,333
       - the cycle after the length byte

  Every event was counted in the cycle given. The model now keeps the
  events of ``DL_CORRECTED``, ``DL_UNCORRECTABLE``, ``SC_CRC``, ``SC_ABORT``
  and ``SC_DUPLICATE`` in these cycles, and a read of a global counter other
  than ``SRAM_SBE`` and ``SRAM_DED`` shows the events of the cycles before
  its register access. Its vectors for the 109 top-level tests that run
  without an upset plan came out unchanged, and the eight tests with an
  upset plan passed.

Not run on this design: ``make formal-long``, ``make model``, ``make test
TEST=ber`` and ``make test TEST=dl_aligner``, the top-level list at seeds
other than 1, and ``make synth`` on its own (its synthesis is the one in
``make pnr``). The downlink units are unchanged since the runs below.

On release 1.5 before those corrections, after the per-channel registers moved into
``kk_regfile_channels``, the check unit's decoder and syndrome registers were
each written from one process, and the campaign took every feature's traffic:

* ``.ci/run`` on clean clones with an empty home folder, on two cores while
  the other six ran the figures below, and on all eight cores (see CI time).
* ``make test TEST=ber SIM=verilator`` (200,000 frames, no unlock), ``make
  test TEST=seu_campaign UPSETS=5000`` at seeds 1, 2 and 3, the tests whose
  figures are in Measured results at seed 1 in the team simulator
  (``clkmon_seu`` in Verilator), ``make test TEST=dl_aligner``, and the unit
  tests and top-level list at seed 2 in the team simulator (``make test
  SEED=2``: ten of ten unit tests and 95 of 95 top-level tests passed).
* The whole ``make pnr`` (see the README's layout table), ``make synth``,
  ``make model`` and the long proofs (see Formal proofs).
* The new top-level tests ``bcast_lengthened_count``,
  ``bcast_start_at_reset`` and ``bcast_step_at_sample`` at seeds 1 to 3 in
  both simulators, each once against a copy of the broadcast's RTL with one
  planted line, which failed (see Top-level tests of the configuration
  broadcast), and ``watchdog_boundary``, ``suppress_watchdog_window``,
  ``bcast_resets`` and ``bcast_start_at_reset`` at seeds 1 to 3 in both
  simulators after their holds were placed from the planned traffic
  (``bcast_resets`` and ``bcast_start_at_reset`` also at seed 4, and at
  seeds 16 and 9, the first at which each moves its hold).
* ``make test TEST=up_check`` in both simulators, the check unit's
  top-level tests, and the planted faults m47, m49 and m52 in both
  simulators, after the decoder change, whose old and new RTL a separate
  equivalence run also found equal.
* ``make pnr-unit UNIT=kk_regfile`` after the split, whose routed netlist
  was proved equal to the new RTL and to the RTL from before the split, and
  the planted faults m06, m08, m13, m26 and m36 in the team simulator.

Not run on that design: the top-level list at seeds other than 1 and 2, and
the top-level tests of the default build at seed 2 in Verilator.

On release 1.5 before those changes, with the configuration broadcast:

* ``.ci/run`` on clean clones with an empty home folder, on six cores and on
  two cores of the machine at the same time, and on two cores before the
  broadcast (see CI time).
* The whole ``make pnr``: the full-size synthesis with its voted-group check
  and equivalence proof, every unit laid out alone, each routed netlist proved
  equal to its RTL, and ``ded_short`` on the netlist, every output known in
  2,702 of 2,702 cycles, in 913 s on six shared cores, and ``make synth`` at
  full size (327,917 cells, +7.8 ps worst setup slack with an ideal clock).
* The six broadcast tests in both simulators, ``bcast_seu`` and
  ``seu_campaign_short`` in Verilator, ``bcast_seu`` also in the team
  simulator, each broadcast test once against a model with one rule changed,
  which failed (see Top-level tests of the configuration broadcast).
* ``watchdog_boundary`` in both simulators, which failed on the frame builder
  that reported boundaries in its build cycles and passes since it reports
  them at the next enable.
* ``make test TEST=ingest_buf`` and ``make test TEST=control`` in both
  simulators before and after their builds and runs were made cheaper, with
  the same checks.
* The planted faults m67 to m72 in the team simulator, and m69 in Verilator.

On release 1.5 after those, ``make formal-long`` (83 of 89 tasks passed and
six had no verdict, in 7,651 s with ``JOBS=4``) and ``make model`` (every
model and every planted protocol fault as expected).

On the final design of release 1.4, with the clock-phase monitor:

* ``.ci/run`` on clean clones with an empty home folder, on six cores and on
  two cores of the machine at the same time (see CI time).
* ``make synth`` at full size (322,939 cells, 62,771 registers, 675 voted
  cells with every copy kept, +49.7 ps worst setup slack with an ideal clock
  and +55 ps estimated), and ``make pnr-unit`` of ``kk_clk_mon``,
  ``kk_regfile`` and ``kk_sc_agent``, each routed netlist proved equal to its
  RTL.
* The eight top-level tests of the clock-phase monitor in both simulators,
  each once against a model with one rule changed, which failed.
* ``suppress_core_window`` in both simulators, and once with the model's core
  reset moved one cycle later, which failed.
* ``suppress_watchdog_window`` in both simulators, and once with the model's
  watchdog event moved one enable earlier, which failed.
* The four tests of back-to-back core resets in both simulators, and once each
  with a model that lost one message fewer or kept the pending markers, which
  failed.
* ``make test TEST=ingest_buf`` in both simulators with the commit-word case,
  and once each with its expectation moved by a cycle, which failed.
* The eight planted faults m59 to m66 in the team simulator, m61 before and
  after ``clkmon_offset`` was given the wrap case.

Not run on release 1.4: the whole ``make pnr`` (its full-size equivalence
proof and the netlist run of ``ded_short``), the layouts of the units that
release 1.4 did not change, ``make formal-long``, ``make model``, the full
``ber`` and ``seu_campaign`` tests, the top-level tests at seeds other than 1,
and ``.ci/run`` on eight cores.

On the final design of release 1.3, with zero suppression:

* ``.ci/run`` on a clean clone with an empty home folder, on five cores of the
  shared machine, one commit before the last (see CI time).
* ``make pnr``: the full-size synthesis with its voted-group check and
  equivalence proof, every unit laid out alone, each routed netlist proved
  equal to its RTL, and ``ded_short`` on the netlist, every output known in
  2,702 of 2,702 cycles.
* ``make test TEST=ingest_buf`` and ``make test TEST=control`` in both
  simulators, and the six top-level tests of zero suppression in both
  simulators.
* The six new planted faults m53 to m58 in the team simulator, and the
  restored rows m05, m10, m11, m17, m19 and m30 and m39's proof in both
  simulators.

Not run on release 1.3: ``make formal-long``, ``make model``, the full ``ber``
and ``seu_campaign`` tests, and the top-level tests at seeds other than 1.

On the final design of release 1.2, with the uplink check unit:

* ``.ci/run`` on a clean clone with an empty home folder, on six cores of the
  shared machine (see CI time).
* ``make pnr``: the full-size synthesis with its voted-group check and
  equivalence proof, every unit laid out alone (the check unit among them),
  each routed netlist proved equal to its RTL, and ``ded_short`` on the
  netlist. Its full-size synthesis is the one that ``make synth`` runs.
* ``make test TEST=up_check`` in both simulators, and the five top-level
  check tests in both simulators.

With the campaign's traffic extended to every feature: ``make test
TEST=seu_campaign UPSETS=5000`` at seeds 1 to 3 and ``seu_campaign_short`` in
both simulators, all passing (see Upset campaign), the other upset tests
(``bcast_seu``, ``clkmon_seu``, ``seu_suppress``, ``fec8_seu``,
``check_seu`` and ``seu_counters``) in Verilator, the model's tests and
``make lint``. ``.ci/run`` and ``make coverage`` were not run again with the
shorter ``seu_campaign_short``, so the CI time figures were measured with the
earlier one.

On the design one step earlier, before the two changes that made the unit
cheaper to simulate and left its logic as it was: ``.ci/run`` on clean clones
on six cores and on two (see CI time).

Not run on the final design: ``make formal-long`` (its check-unit tasks are
described under Formal proofs and in the known issues), ``make model`` (the
protocols it checks are unchanged), the full ``ber`` test (the downlink
receiver is unchanged), and the top-level tests at seeds other than 1.
