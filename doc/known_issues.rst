Known issues
============

Every failing test, missed target, missing feature and known weakness of the
block is listed here with its reason. A test listed here runs in CI and is
reported, but its failure does not fail the run.

Missing features and unfinished checks
--------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Readout proofs outside CI
     - ``readout:records`` checks that each committed byte leaves in exactly
       one record, in order, or is counted by a marker (60 cycles). On
       release 1.1 it passed at the small size in 1141 s with 725 s of
       processor time on two loaded cores (``make formal JOBS=1
       FORMAL_OPTIONS=--only=readout:records``), above a quarter of its
       3600 s limit. The ten steps from 50 on took seven eighths of that
       time, and the last alone about three minutes. In the long proofs on the
       final design of release 1.5 (three jobs beside other work) it passed
       in 491 s, and at two channels and 64-byte regions
       (``readout:records_wide``) in 1,579 s. The two-core measurement was
       not repeated on release 1.5. The proof
       assumes that no ring word is upset, so damaged records are checked in
       simulation only. It runs only in ``make formal-long``, as do the other
       ``_wide`` tasks, at three channels (two for the records proof and its
       cover) and 64-byte regions. ``readout:records_cover`` runs in CI. The
       readout bind file checks grant lengths, resume points, record order,
       lengths, markers and marker reasons in every readout unit test, but not
       the byte values. The check that the staging unit disagrees only after
       a ring read with an error exists in the formal harness only, because
       the bind file does not see the ring's ports.
   * - Bounded service depths
     - At two channels the service bound is T + 1 enables with room for
       transfers of up to T bursts. The depths of 30, 39 and 48 cycles
       (``readout:service``, ``service_2`` and ``service_3``) reach the first
       step at which the count can pass the bound, which is not shown to be
       the worst case of the grant rule. No make target runs these tasks
       deeper or unbounded. The service check bound into simulation covers
       transfers of one burst only.
   * - Timing between units
     - Each unit is laid out alone with 830 ps of input and of output delay on
       every port, in a 2,778 ps period with 60 ps of setup uncertainty. A
       path between two units can then take up to 2 x (2,778 - 830 - 60) =
       3,776 ps and still pass both layouts. The paths between units and the
       top level's own logic (the reset synchronizers and their vote, and the
       gates between units) are therefore timed for setup only in the
       full-size synthesis, before layout and at the slow corner. There the
       worst slack on release 1.5 was +204.7 ps with an ideal clock and +92 ps
       estimated, on a path from the frame builder's state into a staging
       burst register. The wires between units and the skew between their
       clock trees are not timed. The minimum delays do compose, because no
       unit may change an output before 80 ps and every unit is checked for
       hold with inputs from 60 ps on. That leaves 20 ps for the skew between
       two units' clock trees, or 40 ps if the 20 ps of hold uncertainty that
       each unit carries is spent on it too. Maximum delays that add up to the
       period less the uncertainty cannot be given to the ports between units,
       because eight units have combinational paths from an input port to an
       output port (see Paths through units). With 830 ps at the inputs and
       1,888 ps at the outputs, these eight missed setup in synthesis and the
       other eight met it. Registering one end of each such path would remove
       it, at the cost of a cycle on that interface.
   * - Reset tree timing
     - The full design is never laid out, so its synthesis keeps the recovery
       checks from the three reset synchronizers. It reports +2,265.1 ps of
       recovery slack (``make pnr``, release 1.5) on the voted reset net, whose 22,007 pins are driven by one gate, because the
       synthesis tool leaves reset nets unloaded until layout. It times no
       removal check. Neither check is meaningful before the reset nets are
       buffered, and no layout of the top level buffers them.
   * - Expression coverage
     - Verilator places coverage points on procedural code only, so
       continuous assignments and the conditional operator are not measured
       by ``make coverage``.
   * - Scope of the ingest proof
     - The ingest proof starts at the length bytes that the ingest stores,
       so hunt, skip and the fit test are checked in simulation only, and it
       reads the SEC-DED decoder through a stand-in without ``$onehot``,
       which the proof tool's front end rejects.
   * - Watchdog at the top level
     - The watchdog fires at the top level only while the testbench forces its
       boundary input low, because every payload of a working link passes a
       record boundary. The count outside record mode is checked in the
       control unit test only, and no top-level test fires the watchdog in
       the FEC8 code, in the cycle of an alarm clear or with a written core
       reset pending. The hold needs the RTL, so the netlist run cannot fire
       the watchdog.
   * - Planted faults on the suppression registers
     - The six faults drawn for zero suppression came from the ingest's
       changed lines. None was drawn from the suppress bits and ``KEEP`` in
       the register file, which are checked by the control unit test and the
       top-level tests.
   * - Decoder proofs beyond one error per codeword
     - ``make formal`` proves that the check unit's decoding core corrects one
       error symbol in each codeword back to the codeword, in either code and
       behind a frame in the other code (``up_rs_dec:standard_after`` and
       ``up_rs_dec:fec8_after``, bounded at the result step, 53 cycles). The
       same frame from reset (``up_rs_dec:standard`` and ``up_rs_dec:fec8``)
       runs only in ``make formal-long``. It passed in 87 s and 176 s on
       release 1.2, and in 32 s and 68 s in the long proofs on the final design
       of release 1.5. Two forms had no verdict within their 60-minute limit
       there: t errors in one codeword
       (``standard_two`` and ``fec8_four``) and the zero-syndrome property on
       free received bytes (``free_root0`` to ``free_root3``). The step from
       the zero codeword to any codeword rests on the linearity of the
       syndromes and is not proved. Received words beyond t, where a wrong
       correctable flag would matter, a third frame in flight and clears are
       checked only by the core's own assertions (``a_codeword``,
       ``a_corrected``, ``a_latency``) in the unit test and the top-level
       tests.
   * - Monitored-clock synchronizer in the upset campaign
     - The six flops of ``kk_sync_tmr`` are not upset sites. The sites come
       from voted cells and reset synchronizers only, and the model has no
       stage for a copy of the monitored clock. In simulation the three copies
       always agree, so an upset of one copy is masked by the vote. The vote
       register behind them is a voted cell and is a site. Metastability of
       the copies, which the specification bounds, is not simulated.
   * - Long tests outside CI
     - ``ber`` (200,000 frames at a bit error rate of 1e-3) and
       ``seu_campaign`` (5,000 upset events) are left out of CI, which runs
       their shorter forms ``ber_short`` and ``seu_campaign_short`` instead.
       Both were run on the final design of release 1.5, ``ber`` at seed 1 in
       Verilator and the campaign at seeds 1 to 3 (see Verification, Measured
       results).
   * - Figures of earlier releases
     - A few figures in the README and in Verification were read on an
       earlier release and not read again on release 1.5, although their
       tests pass there: the replies across a core reset at 32 channels, the
       packets lost per damaged record at seeds 2 and 3, the run times of
       ``clkmon_window_max`` and most times in the CI history. Each names the
       release it was measured on.
   * - Waived planted fault
     - ``m09`` changes a line that drives only the sink that collects unused
       signals of the slow-control agent, so no port and no test can see it.
       It is the one waived row of the planted-fault table.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Detail
   * - Channel-data share at small bursts
     - With every channel backlogged and no idle fill, 91.11% of the payload
       carries channel data at 32-byte bursts (``make test TEST=burst32``,
       release 1.5) and 95.33% at 64 (``make test TEST=burst64``, release
       1.5). The three-byte record header per burst bounds the share at
       91.43% and 95.52%, so 97% is reachable only from bursts of about 103
       bytes. The share targets of these two tests are checked on the default
       build only.
   * - Priority queue behind repeated core resets
     - The queue depth covers one uplink core reset while messages wait. A
       second core reset written while the markers of the first are still
       pending sends 6N more marker bytes ahead of the queue (144 at 24
       channels, more than the bytes sent between two requests), so a run of
       back-to-back core resets can fill the queue, and the replies that
       then find it full are counted in ``SC_LOST``. The specification gives
       the outcome (Uplink core reset and Priority messages), and
       ``core_reset_run_sc``, ``core_reset_run_sc_large``,
       ``fec8_core_reset_run_sc`` and ``fec8_core_reset_run_sc_large`` check
       it with ten core resets five frames apart: the frames, ``SC_LOST``,
       the drain of the held messages and the retry of a lost reply.
   * - Channel-data share in FEC8 at the status floor
     - With every channel backlogged at 128-byte bursts, the share is 97.57%
       in FEC8 with status at its default interval (``make test
       TEST=fec8_efficiency``, release 1.5). At the 64-frame floor of
       ``STATUS_INTERVAL`` the specification's bound falls to 96.77% in FEC8
       (97.03% in the standard code). This was not measured.
   * - Data lost after a damaged record
     - After a double-bit error in a staging ring word, the back end discards
       the packets with a byte in the damaged record and nothing more,
       because the channel's next data record that contains a packet start
       carries the start flag. The data is lost, never passed on changed, and
       it takes two upsets in one ring word while its burst is held. ``make
       test TEST=ded_ring`` and ``make test TEST=ded_ring_burst32`` measured
       1.0 to 3.0 packets per damaged record (at most 253 bytes) at seeds 1 to
       3 (``SEED=1`` to ``3``) on release 1.1, and 1.0 and 1.4 packets on
       average (at most 2) at seed 1 on release 1.5.
   * - Traffic of the upset campaign
     - ``seu_campaign`` runs every feature at once (see Verification, Upset
       campaign), but the broadcast unit is busy in 84% of its cycles, because
       each start waits for the bound of the one before. The channels'
       counters are not read during the campaign, because the model cannot
       tell the value of a read within a few cycles of a counter event, so
       suppression under upsets is checked through the frames alone. The
       campaign holds no soft reset, bit slip, bit error or payload mode other
       than records, so upsets meet these only in the single-feature tests
       that have them, or in none.
   * - Three flipped bits in one SEC-DED word
     - Like any (72,64) SEC-DED code, the block corrects one flipped bit and
       detects two. A third upset in a word, poisoned or not, can be taken for
       a single-bit error and corrected into a wrong word. That is outside
       what the code can detect.
   * - Ingest queued and bypass words
     - The ingest does not decode its queued words or its bypass word, so an
       upset there is counted in ``SRAM_SBE`` only if the word is later read
       or scrubbed, and not at all if it is discarded first.
   * - Reset synchronizer upset window
     - An upset in one synchronizer holds copy k of every voted cell in reset
       for up to three cycles. A second upset in another copy of any cell in
       that window defeats that cell's vote. In the two cycles that the
       monitor counts for the reset tree, a real upset in another unit raises
       the alarm but is not counted in its ``SEU_*`` counter.
   * - Voted reset for SEC-DED registers
     - ``rst_vote_no`` is a combinational majority of the three reset nets used
       as a reset. Synthesis and layout must keep it free of glitches.
   * - Aligner tie rule untested
     - With header ``0xE4`` two exact matches can never fall in one check
       cycle, so the rule that the lowest offset wins a tie cannot be
       exercised.
   * - Points the specification leaves open
     - The length of a scrub pass, whether ``ALIGN_RESYNC0`` to ``2`` count
       cells of the aligner outside its three cores, and the order in which
       the priority queue fills its entries after a reset. The model refuses a
       read of each of these, and the tests avoid them. A nonzero
       ``SRAM_DED`` depends on the scrub pass, so the tests read it only where
       it must be zero.
   * - Merged channel-reset counts
     - A channel-reset marker that takes the bytes of several resets while its
       record waits (for example over a PRBS pause) wraps its 16-bit count
       past 65,535 bytes, as the specification states, instead of
       saturating. No test and no proof reaches that sum, because the proof
       runs at small regions.
   * - Specified reads the model does not predict
     - The model refuses a read of ``SCHED_STATUS`` outside a transfer or after
       the saved record resumed, so the tests avoid such reads and the rules
       for them are not checked at the top level. The specification does not
       give the cycle from which a record choice sets bit 13 and bits 12:8,
       or what bits 12:8 read while bit 13 is clear.
   * - Counter cycles outside CI
     - The counting cycles that the register tables give were measured once
       against the design (see Verification, What was run). No top-level test
       at seed 1 reads or clears one of those counters within 12 cycles of one
       of its events, so CI would not notice a counting cycle moved by a few
       cycles. ``SC_CRC`` and ``SC_ABORT`` events are at least 9 cycles from
       every register access, because after a check word the agent waits for
       an idle word and raises no event in the next frame.
   * - Readout protocol model
     - The Murphi model of the readout leaves out the word-level bypass,
       transfer counts above one, fill bursts, start flags, the region wrap,
       pointer zeroing at resets, ring upsets and byte timing within a frame,
       and it uses three data bytes per channel, one priority message, one of
       each reset and one double-bit error, to stay under five minutes.
   * - Cell models of the gate-level run
     - The netlist is simulated in ``make pnr`` with cell models written from
       the Liberty functions, because the kit's models are much slower. Before
       each run they are compared with the kit's models in every four-state
       input combination of the combinational cells used and in random steps
       of the flip-flop, but only with at most one of the flip-flop's set and
       reset pins changing at a time, because two at once are a race in the
       kit's own tables. The netlist ties the set pins high. The run has no
       timing.
   * - Double-bit flips the model refuses
     - The reference model does not follow the cycle at which a byte enters an
       ingest word or a ring word is read within a take, so it refuses a
       double flip of an ingest word within five cycles of a byte of its
       channel, a flip of a ring word between its burst's first request and
       its read, and a flip of a priority entry near a push or pop. The
       top-level tests place their flips away from those cycles, and the unit
       testbenches cover the cycles in between.
   * - Unvoted datapath of the check unit
     - The check unit's word register, syndromes, solvers, error search,
       symbol and payload buffers, descrambler and PRBS history are plain
       flops, as the specification allows, because they never reach the
       uplink. An upset there can change the counts of at most two frames.
       The upset campaign forces only voted flops, so this bound is argued
       from the structure and not measured.
   * - Check unit input path
     - The loopback words are classed against both headers in the cycle in
       which they are sampled, so ``up_loop_i`` drives a 16-bit compare, a
       popcount and the finder's next state within one cycle after the input
       delay of the constraints. The unit met timing with margin when laid
       out alone in ``make pnr`` on the final design of release 1.5 (+719.9
       ps setup slack at the slow corner), but this is its tightest input
       path.
   * - Bunch-count steps near the first bit
     - The starts at a bunch count in the top-level tests have ``bcnt_o`` step
       in cycle s - 1, s, s + 1, s + 3 or s + 4 of their first bit, never in
       cycle s - 2 or s + 2. A step in cycle s - 2 is already in the value
       that the prediction starts from and must not be counted again, so the
       lower end of the step window is not tested at the top level.
   * - Unit references share their origin with the RTL
     - The behavioral references inside the unit testbenches of the scheduler,
       slow-control agent and register file come from the same reading of the
       specification as their RTL, so a point misread the same way in both is
       not caught there. The reference model and the top-level tests were
       written from the specification without the RTL.

Paths through units
-------------------

These are the worst paths from an input port to an output port of each unit,
in synthesis at the slow corner with an ideal clock. The first delay is that
of the unit synthesis in ``make pnr`` on the final design of release 1.5, with
the current budgets. The second was reached with 1,888 ps of output delay on
the ports between units, on release 1.5 before the corrections of the
scheduler's configuration load and the channel-reset marker count. The input
and output delays then add up to the period less the uncertainty, so any delay
through a unit misses setup.

.. list-table::
   :header-rows: 1

   * - Unit
     - From
     - To
     - Delay at 830 ps (ps)
     - Delay at 1,888 ps (ps)
   * - ``kk_buf_mgr``
     - ``wr_req_i``, ``rd_req_i``
     - ``wr_ready_o``
     - 1,048
     - 597
   * - ``kk_ch_ingest``
     - ``frame_en_i``
     - ``status_o``
     - 48
     - 41
   * - ``kk_readout``
     - ``frame_en_i``
     - ``ingest_o``
     - 532
     - 178
   * - ``kk_regfile``
     - ``reg_req_i``
     - ``clkmon_reg2hw_o``
     - 1,006
     - 352
   * - ``kk_sc_agent``
     - ``status_interval_i``
     - ``lost_o``
     - 991
     - 301
   * - ``kk_seu_monitor``
     - ``reset_mismatch_i``
     - ``reset_window_o``
     - 62
     - 51
   * - ``kk_up_check``
     - ``reg_i``
     - ``reg_o``
     - 713
     - 78
   * - ``kk_up_framer``
     - ``prio_valid_i``, ``rec_head_i``
     - ``rec_pull_o``
     - 832
     - 280
