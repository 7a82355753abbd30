Design review
=============

The plan was reviewed against the requirements before design work started.
Each finding below was shown with a concrete case and changed the plan. The
last column names the test or run that covers it, or says that none does yet.
The specification (the interface document) carries every fix.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A channel granted in two consecutive frames was read twice from the
       same read pointer, and with a separate grant pointer a double-bit cut
       left the next burst of that channel in flight after the marker.
     - high
     - A channel never has two bursts staging. The read pointer advances at
       staging completion and a cut sets it to the commit pointer seen at the
       grant.
     - ``make test TEST=readout`` (consecutive grants of one channel,
       double-bit cut with more packets committed); top-level ``ded``
   * - 2
     - The enable sat in the shadow set, which loaded only when a transfer
       started, so a disabled channel could never be enabled again.
     - high
     - The enable acts at once. The shadow set loads at transfer start and at
       every frame enable outside a transfer.
     - ``make test TEST=readout`` (disable then enable, shadow write during a
       transfer); top-level ``shadow_write``
   * - 3
     - A channel reset cleared the ingest's words while a granted burst still
       read them through the bypass, so stale bytes went out with no marker.
     - high
     - The reset discards input at once, lets staging and staged records
       finish, then clears the channel and sends a marker.
     - ``make test TEST=readout`` (channel reset while a burst stages from
       bypass words); top-level ``channel_reset``
   * - 4
     - Whole aligner cores were compared as one state, so two upsets in
       different cores and voter groups in one cycle left no majority and
       dropped the lock.
     - medium
     - Every state bit is its own voter group, voted and written back every
       cycle.
     - ``make test TEST=dl_aligner`` (two upsets in two cores); TMR cell proofs
       in ``make formal``
   * - 5
     - Duplicate suppression keyed on the sequence number alone dropped new
       requests that reused it, including the first request after a reset.
     - medium
     - A duplicate equals the last request in sequence number, command,
       address and data. Every reset clears the stored request.
     - ``make test TEST=control``; top-level ``sc_roundtrip``
   * - 6
     - A downlink scrambler restarted every frame let static content repeat the
       frame and plant a second header, and a slipped lock could survive on a
       header that still passed the one-bit check.
     - high
     - The downlink scrambler is self-synchronizing and runs across frames.
       Uncorrectable frames count as bad headers and the unlocked offset
       restarts its count.
     - ``make test TEST=dl_aligner`` (constant user bits at every offset and
       slip); top-level ``ber`` and ``aligner_slip``
   * - 7
     - A lost start word made the agent take address, data and check words as
       start words, losing back-to-back requests and passing about one false
       request in 256.
     - medium
     - A start word is accepted only directly after an idle word, the idle word
       is never a start word, and the agent waits for idle after any abort.
     - ``make test TEST=control`` (bad frame on a start word, then
       back-to-back requests); top-level ``slip_in_sc``
   * - 8
     - Two waiting words per channel did not cover the worst bank wait at 24
       and 32 channels.
     - high
     - Four queued words per channel as SEC-DED codewords, with the bound
       worked in the specification.
     - ``make test TEST=ingest_buf`` (32 channels, every next word on one
       bank); queue-overflow assertion in the ingest
   * - 9
     - Two staging slots pushed the second burst's last read too close to its
       ready frame, with no slack at four frames and idle gaps at five.
     - medium
     - Three staging slots and a staging time of five frames.
     - ``make test TEST=readout`` (three grants in consecutive frames, staged
       before ready asserted)
   * - 10
     - The efficiency budget left out status records, which at short intervals
       pulled the channel-data share below 97%.
     - medium
     - Status interval reset value of 1,024 frames with a floor of 64, records
       of at most 16 bytes, target measured with status at its default.
     - top-level ``efficiency``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 11
     - After one uncorrectable uplink frame the back end cannot tell where a
       channel's next packet starts inside a dense record, so it splits every
       later packet of that channel wrongly.
     - high
     - Data records carry a start flag and a start offset byte, at least once
       every eight records of a channel that contain a packet start. The back
       end discards a channel's data after a lost frame until a flagged record.
     - ``make test TEST=readout`` (flags and offsets checked against the
       testbench model); model test
       ``test_decode_corrects_and_resynchronizes``
   * - 12
     - Constant ``00 10`` bytes inside periodic packets let the ingest take a
       payload byte for idle after every hunt, so the channel never received a
       good packet again.
     - high
     - After a CRC failure of a packet found by hunting, the ingest skips a
       number of idle bytes taken from a per-channel pseudo-random register.
     - ``make test TEST=ingest_buf`` (false resynchronization case); top-level
       ``false_resync``
   * - 13
     - One upset in the single reset synchronizer reset all three copies of
       every voted cell.
     - high
     - Three synchronizers and three reset nets, one per copy. Flops that hold
       SEC-DED words take the majority of the three.
     - ``make test TEST=prim`` (pulse on one synchronizer); top-level
       ``seu_campaign`` includes the synchronizer flops
   * - 14
     - An uplink core reset cut a record in flight and joined old and new
       packets with no indication.
     - high
     - The record in flight is padded to its length, the scrambler and frame
       phase keep running, and every channel gets a marker before new data.
     - top-level ``core_reset``
   * - 15
     - With transfers of several small bursts, the active channel held the
       engine while its burst staged, leaving two slots empty and the link
       mostly idle.
     - medium
     - Free slots go to other eligible channels as fill bursts while the
       active channel stages.
     - ``make test TEST=readout`` (burst 32, transfer count 8); top-level
       ``burst32``
   * - 16
     - Roll-back restored a word that was already queued, so bad one-byte
       packets completed the same word every five bytes and could overrun the
       queue.
     - high
     - Roll-back discards queued words completed after the last commit, and the
       write-wait bound is worked again with it.
     - ``make test TEST=ingest_buf`` (open word with seven committed bytes and
       bad one-byte packets)

Found while writing the specification
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 17
     - The plan asked for a downlink header that differs in at least two bits
       from every window overlapping it at another shift, whatever the data.
       At a shift of seven bits only one bit overlaps, so no 8-bit header can
       meet that.
     - low
     - The header ``0xE4`` meets the rule for shifts of one to six bits, differs
       in the one overlapping bit at seven, and is at distance three or more
       from every window of an all-zero frame. The lock needs eight exact
       matches, and the scrambler makes a false match at shift seven a random
       event.
     - model test ``test_header_differs_from_shifted_windows``; top-level
       ``ber``

Staging engine review
---------------------

The staging engine was changed from three whole slots to a ring of words with a
queue of bursts, and the new specification was reviewed in the same way.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 18
     - A 128-byte burst from byte 4 of a channel's last region word, with
       double-bit errors in that word and in a word after the region wrap, was
       cut at a different word depending on whether "address order" meant
       flat addresses or the stream.
     - medium
     - Words of a burst are read, and the first double-bit error is found, in
       stream order, wrapping at the end of the region.
     - ``make test TEST=readout`` (random cuts in ``ded_cut`` and
       ``ring_cut``); top-level ``ded``
   * - 19
     - Two upsets in one ring word of a burst that waits about eleven frames
       gave a double-bit error after its header had gone out, with no stated
       outcome.
     - medium
     - The record length has gone out before most words are read, so the
       record cannot be cut. A double-bit word that holds record bytes marks
       the record damaged instead, and a marker with reason ``0x04`` follows
       it before the burst is released. Every ring word read with an error,
       single or double, counts as a staging disagreement.
     - ``make test TEST=readout`` (``ring_upset``, ``ring_damage``,
       ``ring_damage_cut``, ``ring_damage_reset``)
   * - 20
     - An uplink core reset with only the tag of a record header sent left it
       open whether the length and header CRC were sent or zeroed, while the
       staging queue that held the record was emptied.
     - medium
     - Header bytes not yet taken are sent as stated and only the remaining
       payload is zero. The frame builder holds the header of the record in
       flight.
     - top-level ``core_reset``; the split header is not forced by a test
   * - 21
     - A second channel reset whose T' fell while the first marker's record
       had begun but not ended could be merged into it or sent apart.
     - medium
     - The new bytes are added only to a marker whose record has not begun.
       Otherwise a new marker is sent.
     - ``make test TEST=readout`` (two resets before the first marker is
       taken); the begun case is not forced by a test
   * - 22
     - The sizing text claimed that at 128 bytes the read backlog allows a
       grant at every second enable, which the ring never lets happen.
     - low
     - Replaced by the case where only the backlog binds: bursts of 17, 17 and
       13 words at consecutive enables.
     - ``make test TEST=readout`` (``full_ring``)
   * - 23
     - The concurrent case of a grant and a release named no cycle, and a
       grant is decided at an enable, where no release occurs.
     - low
     - The row names the grant hand-off in cycle 9n + 3.
     - ``make test TEST=readout`` (random)
   * - 24
     - With double-bit errors before and after the cut, the text did not say
       whether ``SRAM_DED`` counts one or both.
     - low
     - Every word of a cut burst is read and each error in it is counted.
     - not covered; a nonzero ``SRAM_DED`` depends on the scrub pass, so the
       top-level tests read it only where it must be zero
   * - 25
     - Read responses in flight at an uplink core reset had no rule, and the
       staging engine's core clear was missing from the interface table.
     - low
     - No request after T, data of every earlier request dropped, backlog 0 at
       T, and the core clear listed as an input of the staging engine.
     - ``make test TEST=readout`` (``core_reset``)

Double-bit handling review
--------------------------

Double-bit errors in the staging ring, the ingest's open and roll-back words
and the priority queue were passed on as stored. The specification was changed
to mark them (a damaged-record marker, poisoned words and a damaged priority
message, with rules for the back end), and the new text was reviewed in the
same way before the RTL was changed.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 26
     - A damaged record, or the zero-filled record in flight at an uplink
       core reset, was followed only by core-reset markers and then by a new
       data record, which made its packets whole under the back-end rules.
     - high
     - On the core-reset markers the back end discards every packet that is
       not yet whole, of every channel.
     - ``python3 -m pytest model/test_fel.py`` (back-end rules)
   * - 27
     - A double-bit upset in the cycle of a commit, of a byte write or of a
       duplicate request had no outcome, and one reading sent the stored reply
       changed.
     - high
     - A word with a double-bit error in cycle t is poisoned at the end of t,
       and so is every copy taken from it in t. A duplicate checked in that
       cycle executes as a new request.
     - ``make test TEST=ingest_buf``, ``make test TEST=control``
   * - 28
     - Record selection works from the state sampled at the enable, so it
       could not choose the marker of a record found damaged later in the same
       payload.
     - medium
     - The burst stays the oldest held burst, so step 4 chooses its marker at
       the first boundary at which steps 1 to 3 choose nothing.
     - ``make test TEST=readout`` (``ring_damage``); top-level ``ded_ring``
   * - 29
     - A channel whose last record is followed only by idle records never had
       its packets made whole.
     - medium
     - An idle record also makes earlier packets whole, because it is chosen
       only when no marker is due.
     - ``python3 -m pytest model/test_fel.py`` (back-end rules)
   * - 30
     - Many double-bit upsets (data bits 2 and 3, for example) give syndrome
       ``0x03``, which the text both counted once and never counted, and the
       parity-check columns were not given.
     - medium
     - Syndrome ``0x03`` is never counted, and the columns are given under
       Buffer banks. A third upset in a poisoned word can still be corrected
       into a wrong clean word, as for a bank word.
     - ``make test TEST=ingest_buf``, ``make test TEST=control``
   * - 31
     - A priority entry poisoned between the choice of its record and the take
       of its payload would have sent an 8-byte payload under a 5-byte header.
     - medium
     - The builder copies the whole message, and pops it, in the cycle in
       which it chooses the record, and the length comes from that copy.
     - ``make test TEST=control``; top-level ``ded_prio``
   * - 32
     - The table of requests that meet said that any double-bit ring word of a
       cut record gives a ``0x04`` marker, against the text.
     - medium
     - The row names ring words that hold bytes of the cut length.
     - ``make test TEST=readout`` (``ring_damage_cut``)
   * - 33
     - After a double-bit error in the agent's stored words their write-back
       and count were not stated, so the error could count in every cycle.
     - medium
     - Both words are cleared at the end of the cycle, and the error counts
       once.
     - ``make test TEST=control``
   * - 34
     - After a damaged record the back end waits for the channel's next start
       flag, up to seven more records (about 1 KiB at 128-byte bursts).
     - low
     - The channel becomes flag-due, and its next data record that contains
       a packet start carries the start flag, so only the packets with a byte
       in the damaged record are lost.
     - ``make test TEST=readout`` (``damage_flag``, ``damage_since_flag``,
       ``damage_cut_flag``, ``damage_flag_reset``, ``damage_load``); top-level
       ``ded_ring``, ``ded_ring_small``, ``ded_ring_burst32`` and
       ``ded_ring_burst32_small`` (lost packets checked)

Run-time FEC mode
-----------------

The plan of the run-time FEC mode carried two findings of the review of the
later work (rows 35 and 36). Its specification was then reviewed on its own,
apart from its writing, with concrete cases worked through the new text and
its figures recomputed. Rows 37 to 47 are the findings of that review.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 35
     - With each frame's code taken from its header, a five-bit burst in the
       header of an FEC8 frame made it pass as a clean standard frame, and
       eight parity bytes entered the record stream with no error seen.
     - high
     - The code changes on a schedule announced by a priority message, the
       switch is exact, and the header is only a check.
     - top-level ``fec8_header_burst``; model test
       ``test_header_bursts_corrupt_no_record``
   * - 36
     - The four-entry priority queue was sized for 26 bytes a frame, and in
       FEC8 a record in flight and the markers of an uplink core reset hold
       the queue long enough for five replies and a status message.
     - medium
     - Six entries, with the depth argument given for both codes.
     - top-level ``fec8_core_reset_sc``, ``fec8_core_reset_sc_large``
   * - 37
     - A write back to the old code acted on after the first announcement had
       gone out replaced the pending change, so the receiver switched at the
       first switch frame while the block did not, and FEC8 frames were read
       as standard frames with no error seen.
     - high
     - A pending change is never replaced. A write made meanwhile is compared
       again at the switch enable and becomes a second announced change.
     - top-level ``fec8_second_write``; ``make test TEST=up_framer``
   * - 38
     - After a missed announcement, a header burst on the switch frame made
       the four-header fallback start one frame late, so that frame was read
       in the wrong code with no error seen.
     - medium
     - The fallback decodes again from the frame after the last exact header
       of the scheduled code.
     - model test ``test_missed_announcement_is_recovered_from_the_headers``
       (missed announcement with header bursts)
   * - 39
     - The decoder text parsed records before a fallback could decode the same
       frames again, and did not say what happened to their header errors.
     - medium
     - The decoder keeps every frame and its descrambler history and
       withdraws what a fallback decodes again.
     - model test ``test_missed_announcement_is_recovered_from_the_headers``
   * - 40
     - A change loaded while the previous announcement was still being sent
       could overwrite the bytes of the message in flight.
     - medium
     - The frame builder copies the whole message when it chooses it, and a
       new announcement is loaded only with no change pending.
     - ``make test TEST=up_framer``
   * - 41
     - Outside record mode an announcement could be discarded, or paused in
       mid-record past its switch, so the code changed unannounced and the
       loss counter had three sources in one cycle.
     - medium
     - ``UP_MODE`` is held while a change is pending, and a change is set
       pending only in record mode, so every announcement is sent whole
       before its switch and none is discarded.
     - top-level ``fec8_mode_hold``; ``make test TEST=up_framer``
   * - 42
     - The queue argument counted at most three announcements before the
       first pop, where four could come.
     - low
     - With changes never replaced, announcements are 16 frames apart and at
       most two come. The figures are recomputed.
     - top-level ``fec8_core_reset_sc_large``
   * - 43
     - The reasons given for the choice of the FEC8 header were false: other
       values match the standard header's own figures, and three values tie.
     - low
     - The text states the rule adopted and the tie.
     - model test ``test_uplink_header_table``
   * - 44
     - A write of the pending code was said to change nothing in one place and
       to move the switch frame in another.
     - low
     - One rule, given under Code changes, and the table row follows it.
     - ``make test TEST=up_framer``
   * - 45
     - The announcement was available from the enable that loaded it, but the
       load came a cycle later, and a register read in an enable cycle was
       ambiguous.
     - low
     - The announcement is available from the next enable, like a queued
       message, and a read in the cycle of enable n shows the state after
       enable n - 1.
     - ``make test TEST=up_framer``, ``make test TEST=control``
   * - 46
     - An announcement chosen in the last frames before its switch left the
       receiver no time to parse it.
     - low
     - With the mode held, the announcement ends at least seven frames before
       its switch.
     - top-level ``fec8_switch``
   * - 47
     - The upsets of the code schedule's cells had no unit for ``SEU_*``
       counting.
     - low
     - They count in the frame builder's counter.
     - top-level ``fec8_seu``

Uplink check unit
-----------------

The plan of the check unit carried row 11 of the review of the later work,
which is why the unit takes the code from the encoder on the internal source
and from headers with a persistence rule on the loopback source. Its
specification was then reviewed on its own, by a reader who had not written
it and who worked concrete cases through the text.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 48
     - A write that set the enable and inject once together armed a frame,
       but the unit's own hold in reset before its first active cycle dropped
       the arm, so nothing was injected, while another sentence said the first
       frame was injected.
     - medium
     - The arm is a voted cell that survives the hold in reset and is cleared
       only by ``rst_ni`` or its frame. The concurrent-request row names the
       internal source.
     - top-level ``check_enable``; ``make test TEST=up_check``
   * - 49
     - The finder's cycle numbers made it act on a loopback word in the cycle
       it was sampled, without saying so. A design that registered the word
       first was one cycle late everywhere, and an upset of that unvoted
       register could delay the lock and change the frame count.
     - medium
     - Header classes are formed from the source word in its sampling cycle,
       within the input delay of the constraints, and held in voted cells.
     - ``make test TEST=up_check``; ``make formal`` (``up_find:lock``)
   * - 50
     - The text gave two cases where a damaged header costs more than a count.
       A burst that turns the header two frames before a change into the new
       header is a third, decoding two frames in the new code.
     - low
     - The third case is stated. Moving the rule only moves the cost.
     - ``make test TEST=up_check``; model test ``test_loopback_code_rule``
   * - 51
     - The finder was said to unlock after four frames on a slip, but a data
       word near a header restarts the miss count in about 2% of frames.
     - low
     - The text says four frames or more and gives the reason.
     - top-level ``check_loop``
   * - 52
     - The cycle from which a read sees a counter addition was given for the
       status code only.
     - low
     - An addition or clear in cycle t is seen by reads from cycle t + 1.
     - ``make test TEST=control``; top-level ``check_enable``
   * - 53
     - "Clears on any write" could be read as every check counter clearing on
       a write to one of them, and contradicted "only the reset clears".
     - low
     - Only ``rst_ni`` and a write to the counter itself clear it, with one
       clear bit per counter at the interface.
     - ``make test TEST=control``
   * - 54
     - The reset of the unvoted datapath was not given. On one synchronizer
       copy an upset of that synchronizer would clear every frame in flight.
     - low
     - The datapath takes the majority of the three synchronized resets, as
       the SEC-DED holding registers do.
     - ``make test TEST=up_check`` (``copy_reset``, each reset net alone in
       mid-traffic with every count as predicted)
   * - 55
     - The PRBS check relied on a recurrence that the payload mode did not
       state, and a Galois generator of the same polynomial gives another
       sequence.
     - low
     - Payload modes states that every bit is the XOR of the bits 28 and 31
       before it, after 31 ones.
     - top-level ``check_internal`` in PRBS mode

Zero suppression
----------------

The plan of zero suppression carried one finding of the review of the later
work (row 56). Its specification was then reviewed on its own, by a reader who
had not written it, with concrete cases worked through the text and the write
wait bound recomputed. Rows 57 to 61 are the findings of that review. Row 62
was found by the top-level tests of the feature.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 56
     - The keep count was a global shadow register that could load in
       mid-packet. A packet with an event header seen under KEEP = 3 was
       removed whole under KEEP = 0, and a two-byte packet was stored as three
       bytes with one undefined byte when KEEP rose.
     - medium
     - The suppress bit and KEEP are latched per channel at the length byte
       and decide that packet alone.
     - ``make test TEST=ingest_buf`` (writes of KEEP and of the suppress bit
       at every byte position of a short packet); top-level ``suppress_mix``
   * - 57
     - With KEEP = 3 and the commit pointer at byte 7 of a word, a shortened
       packet completed that word again with three bytes already held in the
       next one, so the fifth word came after 29 arrivals (59 cycles), not
       the 32 arrivals and 67 cycles of the write wait bound. The reason given
       for roll-back, eight new arrivals for a word completed again, was also
       false for a bad packet whose length byte completed the word.
     - low
     - The write wait bound is recomputed for that case (at most 23 staging
       reads on one bank in 59 cycles, a wait of at most 56 cycles), and the
       roll-back reason is restated on the words that follow.
     - ``make test TEST=ingest_buf`` (four suppressed packets back to back at
       peak input, queue overflow assertion)
   * - 58
     - The cycle of a roll-back was not stated. A read of the word that holds
       the commit pointer in the cycles after a second CRC byte could come
       from the bank or from the ingest, which differ when the bank copy has
       a double-bit error.
     - low
     - Roll-back and the write of a shortened packet take effect at the edge
       that ends cycle t + 1, and a read requested up to t + 1 is looked up
       before them, with a concurrent-request row.
     - ``make test TEST=ingest_buf`` (``commit_word_case``: the word read in
       every cycle from t - 1 to t + 3 after a bad CRC and a packet removed or
       shortened at every KEEP, at every byte position of the commit pointer,
       with a double-bit error in its bank copy)
   * - 59
     - The discard window of the watchdog's core reset was not given, so a
       suppressible packet ending near the watchdog event had no defined
       outcome.
     - low
     - The watchdog's core reset acts as one written in cycle e + 1 for an
       event at enable e, and the new text refers to the reset's discard
       window rather than to a write.
     - top-level ``suppress_watchdog_window`` (the watchdog fired at enable e
       by a hold of its boundary input, with its core reset, alarm and count
       predicted, and packets ending from t_w - 4 to t_w + 4 under every
       KEEP) and ``suppress_core_window`` (the same packets around a core
       reset written in cycle e + 1)
   * - 60
     - The plan said a suppressed packet raises no request. A shortened packet
       moves the commit pointer, and without a request its bytes would wait
       for another packet of the channel.
     - low
     - A removed packet is no request, and a shortened packet is a request
       like any committed one, under Commit visibility.
     - top-level ``suppress_mix`` (every shortened packet delivered)
   * - 61
     - The section came after the text that used its terms, put the latch
       rule ahead of the rule itself, and gave the write timing three times.
     - low
     - The section follows Ingest behaviour with the rule first, and each
       timing rule is given once.
     - none needed
   * - 62
     - A packet whose second CRC byte came one cycle after the register access
       of a channel reset or an uplink core reset was counted by the design
       and discarded by the model, because "written in cycle t_w" was not
       tied to the register access. The write-one pulse reaches the uplink one
       cycle after the access, and the model had taken the access cycle.
     - low
     - Resets states that a write-one reset whose access is in cycle w is
       written in cycle t_w = w + 1, and the model follows it. The model's
       counter events, which it had placed at the byte, now come one cycle
       after it, as the interfaces state.
     - top-level ``suppress_resets`` (packets ending at t_w and t_w + 1 for
       both resets)

Clock-phase monitor
-------------------

The plan of the clock-phase monitor carried row 13 of the review of the plan,
given here as row 63. Its specification was then reviewed on its own, by a
reader who had not written it and who worked concrete cases through the text.
Rows 64 to 79 are the findings of that review and the gaps it found.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 63
     - The planned monitor counted edges per frame and kept phases as plain
       numbers. An edge dithering between cycle 8 and cycle 0 of the next
       frame gave false missing and doubled edges, a range of 0 to 8, a change
       at every dither and a false alarm, and a downlink slip from offset 71 to
       0 read as 71 steps.
     - medium
     - Faults are judged on the spacing of successive edges (8 to 10 is good),
       and both phases are kept as wrapped differences from a reference.
     - top-level ``clkmon_dither``, ``clkmon_offset``
   * - 64
     - The package kept 13 units while the header gave 14, so the
       disagreement counter of unit 13 had no bit and no register.
     - medium
     - The package gives 14 units, and the register file and the upset
       monitor follow.
     - top-level ``clkmon_seu``
   * - 65
     - Release and alarm clear were write-one bits of the shadow register
       ``CLKMON_CONTROL``. A release written as 0x0100 also cleared both
       enables and W at the next enable, which stopped the monitor.
     - low
     - The two commands moved to the write-one register ``CLKMON_COMMAND``,
       and ``CLKMON_CONTROL`` holds only settings.
     - top-level ``clkmon_windows``
   * - 66
     - The text said that a copy left unresolved is outvoted. Around an edge
       the other two copies often differ, so the vote itself could be
       unresolved and reach the edge detector, the bins and the spacing logic
       as different values.
     - low
     - The vote is taken into a voted register that feeds every use, the
       delay becomes three cycles, and the limit is stated as two copies of
       that register failing to resolve in one cycle.
     - top-level ``clkmon_drift``, ``clkmon_windows`` (window ends and event
       cycles at a delay of three)
   * - 67
     - The cycle in which a loaded limit reached the offset record was
       ambiguous, so an offset alarm could rise a frame earlier or later than
       a model predicted.
     - low
     - The edges of frame n and the record of enable n use the settings as
       they stand in cycle 9n, before that enable's load, and the interface
       row gives the active copies from cycle 9e + 1.
     - top-level ``clkmon_offset``
   * - 68
     - A single glitch counted two phase changes, set the edge alarm and left
       an outlier in the range although the phase never moved.
     - low
     - Only edges at a good spacing record a phase. Every edge still enters
       the histogram.
     - top-level ``clkmon_faults``
   * - 69
     - A row of the concurrent requests started a new window at an enable at
       which the edge enable had been cleared, against the window start rule.
     - low
     - The row says that the window finishes as usual and that the next one
       starts only if the edge enable is still set.
     - top-level ``clkmon_windows``
   * - 70
     - The reset section gave the majority reset to every flop outside a
       voted cell, while the synchronizer copies take one reset each.
     - low
     - The synchronizer copies are named as the exception.
     - top-level ``clkmon_resets``
   * - 71
     - The input was declared a false path with no input delay, against the
       rule that every port has both delays, and a long route would add a
       corner-dependent offset to every measured edge cycle.
     - low
     - The port keeps its delays, and a maximum delay bounds its route to the
       three first flops.
     - none; the constraint is read by synthesis and the router
   * - 72
     - The text said that a read after a core reset returns the same values
       as a read before it, which fails when an edge or an offset record
       falls in between.
     - low
     - A soft reset changes nothing in the monitor, and every read after it
       returns what it would return without the reset.
     - top-level ``clkmon_resets``
   * - 73
     - The cycle in which the aligner's voted lock state and offset change
       was not given, so the offset record at an enable next to a lock or an
       unlock could not be predicted.
     - low
     - The lock reads from the cycle after its check, and a dropped lock
       reads from the cycle after the verdict, t_last + 5.
     - top-level ``clkmon_offset``
   * - 74
     - The jitter was given as a fraction of a cycle, and with more than one
       cycle a good clock gives spacings of 7 or 11.
     - low
     - Jitter plus the first flops' aperture must stay below one cycle
       (2.778 ns).
     - top-level ``clkmon_dither``
   * - 75
     - The cycle in which the settled cycle clears at a restart, and what
       ``CLKMON_EDGE_PHASE`` then reads, were not given.
     - low
     - S and its valid bit clear at the edge that ends cycle 9e + 2, S reads
       0, and the current value is kept.
     - top-level ``clkmon_drift``
   * - 76
     - What ``CLKMON_STATUS`` bits 15:12 read after a release was not given.
     - low
     - They keep the W of the last held window, like the bins.
     - top-level ``clkmon_windows``
   * - 77
     - Pulses of the input shorter than a cycle had no defined outcome.
     - low
     - They are outside the input's specification and may be seen or missed,
       and tests use glitches of whole cycles.
     - top-level ``clkmon_faults``
   * - 78
     - Whether the global alarm clear and the counter and range clears reach
       the monitor's alarms was left to inference.
     - low
     - They leave the alarms alone.
     - top-level ``clkmon_faults``
   * - 79
     - A release with nothing held had no stated outcome.
     - low
     - It has no effect.
     - top-level ``clkmon_windows``

Repeated core resets
--------------------

Row 80 was found when the top-level tests of back-to-back uplink core resets
were written from the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 80
     - Ten uplink core resets, each written five frames after the one before
       while its markers were still pending, with replies and status messages
       waiting. The specification did not say whether the pending core-reset
       markers were kept or sent again, what a core-reset marker in flight
       became, or how the queue recovered, so neither the frames nor
       ``SC_LOST`` could be predicted.
     - low
     - Uplink core reset and Concurrent requests state that the pending
       markers are discarded and the whole set sent again, and that a marker
       in flight is completed with its untaken payload zero. Priority messages
       states the loss on a full queue, the order of the held messages after
       the last markers, and the retry of the last request. The queue depth
       is unchanged, and its weakness stays a known issue.
     - top-level ``core_reset_run_sc``, ``core_reset_run_sc_large``,
       ``fec8_core_reset_run_sc``, ``fec8_core_reset_run_sc_large``

Configuration broadcast
-----------------------

The plan of the configuration broadcast carried row 12 of the review of the
later work, given here as row 81. Rows 82 to 84 were found in the plan while its
specification was written, and rows 85 to 92 by a reader of the specification
who had not written it. The specification was corrected before the RTL was
written.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 81
     - The broadcast line changed at a fixed local cycle. A front end whose
       40 MHz sampling edge falls near that cycle reads every bit at random,
       and modules on either side of it see the start one bunch crossing
       apart.
     - high
     - A register chooses the launch cycle within the frame, set from the
       clock-phase monitor, and a start at a bunch count refers to that cycle.
     - top-level ``bcast_phases``, ``bcast_launch``
   * - 82
     - The plan launched a start at a bunch count in the launch cycle of the
       frame at which ``bcnt_o`` equals B, but ``bcnt_o`` advances at a phase
       set by the downlink, not at the local frame enable. With the counter
       advancing in cycles 9n + 4 and L = 6, ``bcnt_o`` is B - 1 at the frame
       enable 9m and B at enable 9m + 9, so the bit went out in cycle
       9m + 15, where ``bcnt_o`` is B + 1. A module whose counter advances at
       the enables sent in crossing B, so the two started one crossing apart.
     - high
     - The first bit goes out at phase L in the cycle whose front-end sample
       falls at the bunch count B (row 85 corrected the first form of this
       fix).
     - top-level ``bcast_start``, ``bcast_start_offset``
   * - 83
     - Nothing kept the line idle between messages. A start in the cycle in
       which busy fell, or soon after an uplink core reset cut a message in
       mid-byte, put the next start bit one bit time after the last high bit.
       A front end that had lost framing took it for the next byte of the old
       message, failed its CRC and lost the new message as well.
     - medium
     - Every message, like every repeat, starts no earlier than ten frames
       after the last stop bit, the abort or ``rst_ni``. A run of ten high
       bits cannot occur within a message.
     - top-level ``bcast_resets`` (a start after a core reset waits for the
       idle time), ``bcast_start`` (repeats)
   * - 84
     - A bunch count of ``orbit_length`` or more is never shown by
       ``bcnt_o``. A start at it stayed busy for ever and refused every later
       write, until an uplink core reset.
     - medium
     - A write of ``BCAST_BUNCH`` with such a value is refused with reply
       status ``0x03``.
     - top-level ``bcast_start``
   * - 85
     - A front end samples a bit four cycles after its launch cycle, in cycle
       s + 4 for L = (p + 5) mod 9. With ``bcnt_o`` stepping in cycles 9m and
       a front end at p = 0 (L = 5), the first bit went out in cycle 9m + 5
       while ``bcnt_o`` showed B and was sampled in cycle 9m + 9 at B + 1. A
       front end at p = 4 (L = 0) sampled it at B, so row 82's fix only moved
       the split of one crossing from the launch to the front end.
     - high
     - In mode 1 the start bit goes out at phase L in the cycle s for which the
       bunch count predicted for cycle s + 4, from ``bcnt_o`` in cycle s - 2
       counting on without a BC0, is B.
     - top-level ``bcast_step_at_sample`` (``bcnt_o`` steps to B in cycle
       s + 4), ``bcast_start``, ``bcast_start_offset``
   * - 86
     - An uplink core reset set the lines high in cycle T + 1, which is a launch
       cycle only for L = 1. With L = 6 the change fell at the start of the
       cycle holding the front end's sampling edge, and with L = 0 and a
       message starting in cycle T the line carried a low pulse of one
       cycle.
     - medium
     - The bit on the lines in cycle T is held to its end and the lines return
       high at the first launch cycle h after T, which becomes the idle
       point.
     - top-level ``bcast_resets``
   * - 87
     - A send whose last stop bit ended in cycle T, the frame enable of a core
       reset, for example L = 1, n = 1 and s = 9m + 1 with T = 9m + 270, was
       both counted in cycle e_k and abandoned as a send of a busy unit.
     - medium
     - A send whose last cycle is T or earlier is complete and counted, and the
       aborted bit is set only if something remains after T.
     - top-level ``bcast_resets``
   * - 88
     - A start at a bunch count that ``bcnt_o`` never shows, with BC0 every 100
       frames and B = 200, kept the unit busy and every broadcast write
       refused, and only an uplink core reset, which flushes every channel,
       could end it. A count that had just passed blocked the unit for a whole
       orbit with no way to cancel.
     - medium
     - ``BCAST_START`` bit 1 aborts the unit alone, as a core reset does, and is
       never refused.
     - top-level ``bcast_resets``
   * - 89
     - A BC0 that moves the counter can also lengthen a value of ``bcnt_o``,
       for example a wrap to zero in cycle 9m and a BC0 in cycle 9m + 5, so
       two cycles at one launch phase could meet the start rule.
     - low
     - The rule takes the first cycle that meets it, and the specification
       states that a BC0 can shorten or lengthen a value.
     - top-level ``bcast_lengthened_count`` (a BC0 in cycle 9m + 7 after the
       wrap, and a start that waits across the wrap goes out at the first of
       the two cycles that meet the rule), ``bcast_start_offset``
   * - 90
     - The reset text said that busy reads 0 from cycle T + 1 after every core
       reset, while a concurrent-request row accepted a start in cycle T on an
       idle unit, which is then busy from cycle T + 1.
     - low
     - Busy falls at T + 1 only when the core reset abandoned a message.
     - top-level ``bcast_start_at_reset`` (starts in the cycles of two of the
       watchdog's core resets, the second in the first cycle after a
       message), model test ``test_core_reset_at_the_last_cycle_of_a_send``
   * - 91
     - A receiver still inside a message cut short took the next length byte for
       its next data byte, because no rule told it where a message ends.
     - low
     - The bytes of a message follow each other without a gap, so a high line
       where a start bit is due ends the message.
     - top-level ``bcast_resets`` (receivers after messages cut short)
   * - 92
     - The first accesses after ``rst_ni`` and after a written core reset that the
       text gave (cycle 0 and cycle T + 1) cannot be made through slow
       control, so a verifier could not know which first access to test.
     - low
     - The specification states which first accesses can occur: after lock
       following ``rst_ni``, and in cycle T + 1 after the watchdog's core reset
       or an abort.
     - top-level ``bcast_resets`` (a start in cycle T + 1 after the watchdog's
       core reset)

Faults found in the released design
-----------------------------------

Rows 93 to 95 were shown on the design itself, each with a case that the
earlier tests did not reach. The readout testbench's reference shared the
fault of row 93 and the model shared that of row 94, so those tests agreed
with the design.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 93
     - Channel 0 alone in a transfer of 12 bursts of 16 bytes, new shadows of
       40 and 3 written, then a priority reset that completes at the enable
       where channel 0's burst completes. Channel 0 was granted again with
       its old active configuration and sent 12 bursts of 16 bytes. An uplink
       core reset or step 1 of the grant rule ending a transfer left the
       active copy stale for one frame in the same way.
     - medium
     - The shadow loads once that enable's core reset, a completing priority
       reset and step 1 have acted (Channel state). The RTL, the model, the
       unit testbench's reference and the readout proof's configuration
       properties follow that rule, and a new proof property checks the
       configuration that every grant carries.
     - top-level ``prio_reset_shadow``, ``prio_reset_shadow_large``; readout
       unit cases ``prio_reload``, ``prio_reload_order``, ``drop_reload``,
       ``core_reload``, ``reload_random``; ``make formal``
       (``readout:safety``)
   * - 94
     - A one-byte packet whose second CRC byte arrives in cycle t_w of a
       channel reset, one cycle before the clearing enable. The marker
       reported 0 bytes dropped where 2 were committed, because the count
       was taken from the pointer visible to the scheduler, which follows a
       commit only four cycles later. Packets ending in the three cycles
       before the clear were lost from every count.
     - medium
     - The ingest exports a second commit pointer that covers every packet
       whose last byte came before the enable (Internal interfaces), and the
       marker counts K - P from it, also when it is added to a pending
       marker.
     - top-level ``channel_reset_commit``, ``channel_reset_commit_random``
       and their 32-channel variants (``+ACCOUNT_CHECK=1``); ``make formal``
       (``ingest:pointer``, ``readout:safety``)
   * - 95
     - A full-size synthesis with -50 ps of worst setup slack passed ``make
       synth`` and ``make pnr``, because the check read the full design's
       summary only for its form.
     - medium
     - Both targets fail on a negative ideal or estimated full-size slack.
       The port budgets of the units do not compose, so the paths between
       units stay timed only in the full-size synthesis, as the known issues
       state.
     - ``make synth``, ``make pnr``, shown to fail on copies of the summary
       with -50 ps
