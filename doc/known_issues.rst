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
   * - Layout sign-off in one run
     - ``make pnr`` ran in one command with the ingest input stage and the
       staging ring: the full-size synthesis and its equivalence proof, and
       the layout of all twelve units at the default size with every net
       routed, no router violation, every port delayed, no negative slack at
       either corner and each routed netlist equal to its RTL. Its last step,
       the gate-level test, had not finished, so the run has not passed as a
       whole. The error flags of the ingest words and the staging ring were
       added after it, and their units were not laid out again.
   * - Gate-level run from an unknown start
     - ``e2e_one_channel`` on the synthesized netlist of the full default
       build, started from unknown register values, reached cycle 12,000 of
       13,500 with no failing check and no unknown control output, at about
       200 cycles a minute, and was stopped. Bank upsets through the macro
       model build in the netlist mode but no netlist test uses them.
   * - Readout proofs outside CI
     - The bounded readout proofs (``readout:safety`` at 60 cycles,
       ``readout:service``, ``service_2`` and ``service_3`` at 48, 57 and 66
       cycles) passed at those depths on the staging ring before the ring's
       error flag was added, in 10 to 25 minutes each. With the flag they ran
       past their 40-minute limits on eight cores (at steps 48, 44, 42 and 44),
       so they run only in ``make formal-long``, and CI runs the readout's
       cover tasks only. The harness leaves the ring's decoders free, and
       tying the flag in the harness was not tried. ``readout:records`` (each committed byte leaves
       in exactly one record, in order, or is counted by a marker; 2 channels,
       no resets, 60 cycles) and its cover reached no verdict within an hour
       twice, getting to step 56 of 60 with no failure. The readout bind file
       checks grant lengths, resume points, record order, lengths and marker
       counts in every readout unit test, but not the byte values.
   * - Bounded service depths
     - For transfers of up to two and three bursts (``readout:service_2`` and
       ``service_3``), the depths of 57 and 66 cycles reach the first step at
       which the count can pass its bound of 5 and 7 enables with room, not
       the worst case of the grant rule, which ends near enable 12 and
       enable 22. The service check bound into simulation covers transfers of
       one burst only.
   * - Expression coverage
     - Verilator places coverage points on procedural code only, so
       continuous assignments and the conditional operator are not measured
       by ``make coverage``.
   * - Later work of the requirements
     - The run-time FEC mode with eight parity bytes, the on-chip uplink
       decoder, zero suppression, the configuration broadcast and clock-phase
       monitoring are not built.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Best figure and reason
   * - CI time
     - On eight cores CI aims at half an hour and takes about 70 minutes (see
       the verification document), most of it in the Verilator builds of
       ``make coverage``. No two-core run was made. Runs on a loaded machine
       project well over two hours on two cores, past the limit of a CI run.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Detail
   * - Channel-data share at small bursts
     - With every channel backlogged, 91.11% of the payload carries channel
       data at 32-byte bursts (``burst32``) and 95.34% at 64 (``burst64``),
       with no idle fill. The three-byte record header per burst bounds the
       share at 91.43% and 95.52%, so 97% is reachable only from bursts of
       about 103 bytes. The share targets of these two tests are checked on
       the default build only.
   * - Double-bit errors in staging ring words and ingest words
     - Two upsets in one staging ring word while its burst is held send the
       data as stored, with no marker, because the record length goes out
       before most words are read. Two upsets in one ingest open or roll-back
       word leave the data uncorrected, and a committed byte carrying the
       flip reaches the bank and the uplink unmarked. Both are counted as
       disagreements, and both need two upsets in one word, outside the
       single-upset model.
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
     - With header ``0xE4`` two exact matches can never fall in one check cycle,
       so the rule that the lowest offset wins a tie cannot be exercised.
   * - Points the specification leaves open
     - Which good downlink frame loopback mode sends when a frame ends near
       the enable, which payload a new ``UP_MODE`` first applies to, the
       active channel in ``SCHED_STATUS`` outside a transfer and when its
       saved-valid bit clears, the length of a scrub pass, and whether
       ``ALIGN_RESYNC0`` to ``2`` count cells of the aligner outside its three
       cores. The model refuses a read of each of these, and the tests avoid
       them. A nonzero ``SRAM_DED`` depends on the scrub pass, so the tests
       read it only where it must be zero. Bit 14 of ``SCHED_STATUS`` clears
       within 36 cycles and cannot be seen set through slow control.
   * - Readout protocol model
     - The Murphi model of the readout leaves out the word-level bypass,
       transfer counts above one, fill bursts, start flags, the region wrap,
       pointer zeroing at resets, ring upsets and byte timing within a frame,
       and it uses three data bytes per channel, one priority message, one of
       each reset and one double-bit error, to stay under five minutes.
   * - Unit references share their origin with the RTL
     - The behavioral references inside the unit testbenches of the scheduler,
       slow-control agent and register file come from the same reading of the
       specification as their RTL, so a point misread the same way in both is
       not caught there. The reference model and the top-level tests were
       written from the specification without the RTL.
