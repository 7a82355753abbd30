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
   * - Bank RAM macro mapping
     - ``kk_sram_1p`` holds a behavioral array. The mapping of the banks to the
       PDK's RAM macros is not written, so ``make pnr`` cannot take the full
       design to layout.
   * - ``make pnr`` and equivalence of routed netlists
     - Not run to completion. See the verification document for what the
       synthesis and layout runs reached.
   * - Line and branch coverage target
     - ``make coverage`` collects Verilator coverage from the top-level list, but
       the 90% figure and the exclusion list are not established.
   * - PRBS and loopback payloads, downlink PRBS check
     - Built and covered by unit tests only. The reference model does not model
       them, so no top-level test checks them.
   * - ``SCHED_STATUS`` and the bank error counters
     - Not modelled, so top-level tests do not read them.
   * - Later work of the requirements
     - The run-time FEC mode with eight parity bytes, the on-chip uplink
       decoder, zero suppression, the configuration broadcast and clock-phase
       monitoring are not built.

Missed targets
--------------

No stated target has been measured as missed. Figures are in the
verification document with the make target that measured each.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Detail
   * - Small bursts fill the link poorly
     - Three staging slots with five frames of staging allow at most three
       bursts per seven frames. At a burst size of 32 with all channels
       backlogged, 52.7% of the payload carries channel data (top-level
       ``burst32``). Fill bursts keep every free slot in use, but the slot count
       bounds the rate. The 97% target is stated at the default burst of 128.
   * - Reset synchronizer upset window
     - An upset in one synchronizer holds copy k of every voted cell in reset
       for up to three cycles. A second upset in another copy of any cell in
       that window defeats that cell's vote.
   * - Voted reset for SEC-DED registers
     - ``rst_vote_no`` is a combinational majority of the three reset nets used
       as a reset. Synthesis and layout must keep it free of glitches.
   * - Downlink PRBS count after a gap
     - A frame whose user bits are not checked leaves a gap in the checked
       stream, so the next checked frame can be counted once without a real
       error.
   * - Aligner tie rule untested
     - With header ``0xE4`` two exact matches can never fall in one check cycle,
       so the rule that the lowest offset wins a tie cannot be exercised.
   * - SEC-DED corrections outside the counters
     - Corrections in the priority queue entries and the stored request of the
       slow-control agent are not counted as disagreements, because only voted
       cells report them.
   * - Unit references share their origin with the RTL
     - The behavioral references inside the unit testbenches of the scheduler,
       slow-control agent and register file come from the same reading of the
       specification as their RTL, so a point misread the same way in both is
       not caught there. The reference model and the top-level tests were
       written from the specification without the RTL.
