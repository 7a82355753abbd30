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
   * - ``make pnr`` gate-level step
     - Every unit was laid out, routed without violations and proved equal to
       its RTL, and the full synthesized netlist was proved equal to the RTL.
       The last step of ``make pnr``, one top-level test on the synthesized
       netlist, does not build yet: the testbench instantiates the top with its
       ``CFG`` parameter and flips bank bits through the behavioral RAM array,
       and the netlist has neither. The whole ``make pnr`` has not been run in
       one go.
   * - Gate-level run from an unknown start
     - The RTL leaves reset with every control output known in four-state
       simulation of ``e2e_one_channel``. The synthesized netlist was run from
       unknown values for about 540 cycles of that test with no failing check,
       but not to the end.
   * - Row register of the large build's banks
     - In builds with more than 2048 rows per bank, the voted register that
       selects the macro row of a read has no reset and its disagreement bit is
       not reported. It holds unknown values until the bank's first read.
   * - Unvoted counter in the staging engine
     - ``taken_q`` in the staging engine is an 8-bit control counter on the
       voted reset that is neither voted nor a SEC-DED word.
   * - Bounded formal proofs
     - ``make formal`` passes, but the scheduler's proofs are bounded at 60
       cycles (about six frame enables), the aligner's unlock bound at 70
       cycles, and bounded service is proved only for transfers of one burst.
       With longer transfers an eligible active channel takes every free slot
       for its whole transfer count, as the grant rule says, so its service
       bound grows with the transfer count. The scrambler, interleave, header
       and gearbox of the encoder are left to simulation.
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

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Best figure and reason
   * - No changed uplink frame across 5,000 upsets
     - The full ``seu_campaign`` (5,500 upsets in 5,000 events) changes no fast
       command and no payload byte except the alarm flag of the status
       messages, which reports ``seu_alarm_o`` as specified. The expected
       vectors come from the run without upsets, where that flag is clear, so
       the test fails and is marked as a known issue. The short campaign in CI
       ends before the first status message and passes.
   * - 360 MHz at full size before layout
     - Timed without layout, the full default build (``make synth``) misses the
       clock by 161 ps on the path from ``fe_data_i`` through the SEC-DED
       encoder into the ingest's roll-back codeword. The ingest laid out alone
       (``make pnr-unit UNIT=kk_ch_ingest``) meets the clock with 658 ps to
       spare, and every other unit meets it after layout at both corners.

Planted faults not killed
-------------------------

``make mutants`` kills 25 of the 30 planted faults. Two are waived as
equivalent in the table (``m09`` drives only the sink of unused signals, and
``m13`` changes response data that the agent never uses for a write). The
other three survive and stay listed here until a test kills them.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Fault
     - Reason
   * - ``m16``
     - A fault in the monitor's own disagreement output survives, because no
       test upsets the monitor's cells and reads its counter.
   * - ``m17``
     - Saturating instead of wrapping the status sequence number survives,
       because no test sends 256 status messages.
   * - ``m25``
     - A fault in the open-word row given to the scrubber survives, because
       skipping the wrong row has no effect that a test observes at the ports.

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
