kathakali-fel interface specification
=====================================

kathakali-fel concentrates up to 32 front-end byte streams into one uplink of
288-bit frames and terminates one downlink of 72-bit frames. The whole block
runs on one clock, ``clk_i``, at 360 MHz. A frame lasts nine cycles and is
marked by a one-in-nine frame enable, never by a second clock. This document
defines what is seen at the ports and in the registers, precisely enough to
build a reference model and tests without reading the RTL. Where this document
and the RTL disagree, the RTL is wrong.

Build configuration
-------------------

The top, ``kk_fel_top``, takes one parameter ``CFG`` of type ``kk_cfg_t``
(package ``kk_pkg``). Every unit receives the same struct.

.. list-table::
   :header-rows: 1

   * - Field
     - Range
     - Default
     - Meaning
   * - ``channels``
     - 8 to 32
     - 24
     - number of front-end channels N
   * - ``region_bytes``
     - 512, 1024, 2048, 4096
     - 1024
     - circular buffer region of each channel, R
   * - ``lock_count``
     - 2 to 15
     - 8
     - consecutive exact headers needed to lock the downlink
   * - ``unlock_threshold``
     - 2 to ``unlock_window``
     - 8
     - bad frames within the window that drop the lock
   * - ``unlock_window``
     - 8 to 64
     - 64
     - length of the sliding window, in frames
   * - ``orbit_length``
     - 2 to 4096
     - 3564
     - bunch counter period, in frames
   * - ``max_burst``
     - 128
     - 128
     - largest burst, in bytes

The builds that ship and are linted and tested are 24 channels with 1 KiB
regions (default), 8 channels with 512 B, 32 channels with 4 KiB, 13 channels
with 2 KiB, and the default with a lock count of 4, an unlock threshold of 4
and a window of 16.

Ports
-----

Every output is driven from a voted register. Every input except ``rst_ni``
and ``clk_mon_i`` is sampled on the rising edge of ``clk_i``. Those two are
asynchronous and reach the logic through synchronizers only.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - 360 MHz clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous active-low reset
   * - ``fe_valid_i``
     - in
     - N
     - channel c presents a byte in this cycle
   * - ``fe_data_i``
     - in
     - N x 8
     - front-end bytes, channel c in bits ``[c]``
   * - ``up_data_o``
     - out
     - 32
     - uplink word, every cycle, bit 31 first on the wire
   * - ``up_frame_o``
     - out
     - 1
     - high with word 0 of every uplink frame
   * - ``dl_data_i``
     - in
     - 8
     - downlink byte, every cycle, bit 7 first on the wire
   * - ``fc_o``
     - out
     - 8 (``kk_fc_t``)
     - fast command of a good downlink frame, for one cycle
   * - ``bcnt_o``
     - out
     - 12
     - bunch counter
   * - ``dl_user_o``
     - out
     - 24
     - user bits of a good downlink frame
   * - ``dl_user_valid_o``
     - out
     - 1
     - ``dl_user_o`` holds valid user bits, for one cycle
   * - ``dl_locked_o``
     - out
     - 1
     - voted downlink lock
   * - ``seu_alarm_o``
     - out
     - 1
     - a disagreement or watchdog event since the last alarm clear
   * - ``up_loop_i``
     - in
     - 32
     - loopback words for the uplink check unit, aligned as on ``up_data_o``
   * - ``clk_mon_i``
     - in
     - 1
     - front ends' 40 MHz clock for the clock-phase monitor, asynchronous
   * - ``fe_cfg_o``
     - out
     - N
     - configuration line of front end c in bit c, one bit per frame, high
       while idle

Reset and cycle numbering
-------------------------

``rst_ni`` is asserted asynchronously and released through three separate
two-flop synchronizers, one for each copy of every voted register. A single
upset in one synchronizer therefore resets one copy only, which the vote masks
and the next edge repairs. The few flops outside voted cells (SEC-DED holding
registers and the datapath of the uplink check unit) take the bitwise majority
of the three synchronized resets. The copies of ``kk_sync_tmr`` are the
exception: they take one synchronized reset each, like the copies of a voted
cell.

Cycle 0 begins at the second rising edge of ``clk_i`` after ``rst_ni`` rises,
when the synchronized reset has been released. Inputs are first sampled at the
end of cycle 0. The internal frame enable is high in cycle 0 and in every ninth
cycle after it, so frame enable n is in cycle 9n. During reset and in cycles 0
to 8, ``up_frame_o`` and ``up_data_o`` are zero. Uplink frame m starts in cycle
9m + 9 with ``up_frame_o`` high, and frames follow every nine cycles without a
gap.

The phrase "in cycle t" means, for an input, the value sampled at the rising
edge that ends cycle t, and, for an output, the value that it holds between the
edge that starts cycle t and the next one.

Front-end channels
------------------

Packet format
~~~~~~~~~~~~~

A channel sends at most one byte per cycle (``fe_valid_i[c]`` high) and at most
four bytes in any frame of the front end's own 40 MHz timing. A channel cannot
be stalled. The byte stream is a sequence of idle bytes and packets.

.. list-table::
   :header-rows: 1

   * - Field
     - Bytes
     - Value
   * - idle
     - 1
     - ``0x00``, between packets, any number including none
   * - length L
     - 1
     - 1 to 255, payload bytes that follow
   * - payload
     - L
     - any
   * - CRC
     - 2
     - CRC-16 over the length byte and the payload, high byte first

The CRC-16 has polynomial ``0x1021``, initial value ``0xFFFF``, no reflection
and no final inversion (the check value of the ASCII string ``123456789`` is
``0x29B1``).

Ingest behaviour
~~~~~~~~~~~~~~~~

Each channel has a receive state that is one of hunt, sync and drop.

* After any reset the channel is in hunt with a skip count of zero and its
  hunted flag set. In hunt, non-idle bytes are discarded. An idle byte either
  decrements a non-zero skip count or, with a skip count of zero, moves the
  channel to sync.
* In sync, an idle byte is discarded and a non-zero byte is a length byte L.
  If L + 1 bytes fit in the region's free space, the length byte, the L payload
  bytes and the two CRC bytes are received. Otherwise the channel enters drop,
  discards the next L + 2 bytes whatever they are, counts one dropped packet and
  returns to sync.
* A received packet whose CRC matches is committed: its length byte and
  payload (not the CRC) become part of the channel's byte stream. The hunted
  flag clears. Zero suppression, where it is enabled, may instead remove the
  packet or commit a shorter one, as given under Zero suppression.
* A received packet whose CRC fails is removed, counted as a bad packet, and
  the channel enters hunt. If the hunted flag was already set, the channel's
  skip register first advances one step and the skip count is loaded with its
  low three bits. Otherwise the skip count is zero. The hunted flag is then set.

The skip register is eight bits with seed ``0xA5``, loaded at every reset of
the channel, and steps as ``next = {s[6:0], s[7] ^ s[5] ^ s[4] ^ s[3]}``. The
skip breaks a false resynchronization that repeats with the traffic's period,
as when a constant ``0x00`` in the payload is taken for idle again and again.

Free space is ``R - (W - P)``, where W is the channel's write pointer (the
position of the next byte to store, equal to the commit pointer at a length
byte) and P is its read pointer. The fit test of a length byte in cycle t sees
every read-pointer advance made at a frame enable in a cycle no later than
t - 2.

Zero suppression
~~~~~~~~~~~~~~~~

Front ends send a packet for every event, and most events leave the payload
empty but for a short event header. A channel whose ``CH_CONTROL`` bit 2 is set
removes such packets, or shortens them to their header. The keep count KEEP,
from 0 to 3, is the number of leading payload bytes that form the header. It is
held in ``SUPPRESS_KEEP`` and is one value for all channels.

A received packet of length L is suppressed when all of these hold:

* the channel's suppress bit was set at its length byte,
* L is greater than KEEP as it was at its length byte,
* payload bytes KEEP to L - 1 (payload byte 0 follows the length byte) are all
  ``0x00``,
* its CRC matches.

A suppressed packet with KEEP = 0 leaves no trace in the channel's stream. The
write pointer returns to the commit pointer as in a roll-back, and the commit
pointer does not move. A suppressed packet with KEEP of 1 to 3 is committed as
a packet of length KEEP. Its KEEP + 1 bytes (the length byte KEEP and payload
bytes 0 to KEEP - 1 of the original packet) follow the previous commit pointer,
which advances by KEEP + 1. The back end thus sees a well-formed packet of
length KEEP for every event.

A packet of length KEEP or less is not suppressed, and is committed whole if
its CRC matches. A packet whose CRC fails is a bad packet as given under Ingest
behaviour, whatever its payload. The fit test of the length byte is unchanged,
so a packet is tested at its full size L, and a packet that does not fit is
dropped.

A channel latches its suppress bit and KEEP when it stores a length byte, that
is, in sync with a length byte that passes the fit test. The latched pair
decides that packet alone, and a register write while the packet is received
applies to later packets only. A write whose register access is in cycle w
applies to length bytes in cycles w and later.

A suppressed packet is counted in the channel's ``SUPPRESSED`` counter, one
cycle after its second CRC byte like a bad-packet event, and not in
``BAD_PACKETS``. The channel returns to sync and its hunted flag clears, as
after any packet whose CRC matches. The skip register and skip count do not
change. A byte in the cycle after the second CRC byte is handled in sync
against the commit pointer after the suppression. A length byte there is thus
tested for fit with W equal to that pointer and stored after the short packet,
and no byte is lost.

The suppress bit of every channel and KEEP are zero after ``rst_ni``. A channel
reset or an uplink core reset discards the channel's input as given under
Resets, so a packet that loses a byte to the discard is neither committed,
suppressed nor counted, and the next packet latches its own pair. The
``SUPPRESSED`` counter keeps its value through both, as the channel's other
counters do.

The latched suppress bit and KEEP, the count of payload bytes taken, the flag
that records a non-zero byte and the kept header bytes are voted cells of the
ingest (unit 0).

Pointers and regions
~~~~~~~~~~~~~~~~~~~~

Every channel's stream is addressed by 16-bit byte pointers that count from 0
after a reset of the channel and wrap at 65536. Byte pointer p is stored at
byte ``p mod 8`` (byte 0 in bits 63:56) of word ``c * R/8 + (p mod R) / 8`` of
a flat word space. Word a is held in bank ``(a + c) mod 4`` at row ``a / 4``.
Consecutive words of a channel therefore rotate over the four banks.

The commit pointer K is the pointer after the last committed byte. The read
pointer P is the pointer after the last byte taken by a completed burst. The
committed bytes of a channel are ``K - P``.

Commit visibility
~~~~~~~~~~~~~~~~~

A packet whose second CRC byte is in cycle t is visible at the frame enable in
cycle T if and only if ``T >= t + 4``. From that enable on, its bytes count as
committed for the scheduler, and its arrival is a request. Every committed byte
is readable by the staging engine from the enable at which it is visible,
whether it is still held by the ingest or already in a bank.

The same rule holds for a packet shortened by zero suppression, with t the
cycle of the original packet's second CRC byte. A packet removed by zero
suppression leaves the commit pointer unchanged and is no request.

Roll-back
~~~~~~~~~

The ingest packs bytes into 64-bit words and queues full words, up to four per
channel, until the channel's bank accepts them. When a packet fails its CRC,
the write pointer returns to the commit pointer, and every queued word that was
completed after the last commit is discarded. The queued words thus always hold
committed bytes only, in address order, so a word queued at time t0 is the
oldest of at most four when the fifth is completed, at least 32 byte arrivals
later.

The roll-back takes effect at the edge that ends cycle t + 1, where t is the
cycle of the second CRC byte, so a staging read requested in cycle t + 1 or
earlier is looked up before it. A packet removed by zero suppression rolls back
in the same way. A shortened packet rolls back and writes its KEEP + 1 bytes
from the commit pointer at the same edge. If they reach the end of the word
that holds the commit pointer, that word is completed again and queued, and up
to three of the bytes are held in the next word.

Buffer banks
------------

Four single-port banks hold 72-bit words: 64 data bits and 8 check bits of a
Hsiao (72,64) SEC-DED code. Check bit j has the unit column ``1 << j``. Data bit i,
for i below 56, has the i-th eight-bit value of weight three in ascending
order (``0x07``, ``0x0B``, ``0x0D``, ...), and data bit 56 + r has ``0x1F``
rotated left by r bits. The syndrome is the XOR of the columns of the flipped
bits. Each bank serves at most one access per cycle in
this order: the staging engine's read, then one ingest write (round-robin over
the channels whose oldest queued word maps to that bank), then the scrubber.

A read returns corrected data three cycles after its request. A single-bit
error is corrected and counted in ``SRAM_SBE``. A double-bit error is flagged
to the reader and counted in ``SRAM_DED``. Both counters also count errors in
words that the ingest still holds and serves through the bypass. When several
channels want one bank, the channel after the last one granted on that bank
goes first.

A request for the row of a channel's open word is served from the bank, not
the bypass, while the open word is a full region or more ahead of the read
pointer, because that row then still holds unread bytes of the previous lap.

Bank contents after power-up are undefined. The buffer manager keeps, for each
channel, how far into its region words have been written since reset, and the
scrubber neither counts nor rewrites errors in a word that has not been
written.

The scrubber walks every row of every bank in order, using only cycles that no
other access wants. It reads a word and, if it finds a single-bit error, writes
the corrected word back. It skips each row that holds some channel's partly
filled word. A write-back is cancelled if any write reached the same word after
the scrub read it. A double-bit error found by the scrubber is counted and left
in place.

Write wait bound
~~~~~~~~~~~~~~~~

A queued word must reach its bank before the channel completes a fifth word.
At 4 bytes per front-end frame, 32 further byte arrivals take at least 67
cycles (28 bytes in seven whole frames plus four in the eighth, counted from
the last arrival of the first frame). In that time the word waits at most for
31 writes of other channels, because the round-robin serves each of them once
before it, for at most 25 staging reads on its bank, and for two cycles of
pipeline. The staging engine reads at most one word per cycle, and consecutive
words of a burst rotate over the four banks, so a burst of w words read in the
window puts at most ``(w + 3) / 4`` reads on one bank. A burst granted at enable
n is read in cycles 9n + 5 to 9n + 37, so at most 11 bursts have reads in a
window of 67 cycles, and their at most 67 words give at most
``(67 + 3 * 11) / 4 = 25`` reads on one bank. The total, 58 cycles, is below 67
at 32 channels, so no queued word is ever overwritten. Roll-back keeps the
bound because discarded words leave the queue, and a word completed again by
new bytes is followed by empty words, so 32 arrivals still separate it from the
fifth. A word completed again by a shortened packet is followed by up to three
held bytes. The fifth word then needs at least 29 arrivals, which take at least
59 cycles, and in 59 cycles at most 11 bursts put at most
``(59 + 3 * 11) / 4 = 23`` reads on one bank. Its wait of at most
31 + 23 + 2 = 56 cycles is below 59.

Readout scheduler
-----------------

The scheduler follows the channel model of the DMA controller described in the
TMS320F2837xD DMA register guide, sections 3 and 4, in its burst, transfer and
wrap semantics, its shadow registers and its priority channel. That guide's
16-bit word units, its six channels, its register offsets and its debug halt
do not apply.

Channel state
~~~~~~~~~~~~~

Every channel has an enable bit, a shadow configuration written by slow control
(burst size in bytes, 1 to 128, and transfer count in bursts, 1 to 255), an
active configuration used by the logic, and a context: the read pointer P, the
bursts left in its transfer, an in-transfer flag, the bytes before the next
packet start (``pkt_left``), and the records since its last start flag
(``since_flag``, 0 to 7). A reset of the channel sets its pointers to zero,
``pkt_left`` to 0 and ``since_flag`` to 7.

The enable acts at once. The shadow configuration loads into the active one at
every frame enable at which the channel is not in a transfer once that
enable's uplink core reset, a priority reset completing there and step 1 of
the grant rule have acted, before the grant decision at that enable, and at no
other time.

Eligibility
~~~~~~~~~~~

A channel is eligible at a frame enable if it is enabled, has committed bytes
(``K - P > 0``), has no burst staging and no reset pending, and no priority or
uplink core reset is pending.

Grant rule
~~~~~~~~~~

At every frame enable the scheduler first completes the burst granted five
enables earlier, then applies the following steps with the state that results.

1. If the active channel has a transfer, is not staging and is not eligible,
   its transfer ends and the round-robin pointer moves to the channel after it.
2. If the staging engine has no room (see Staging engine), nothing is granted.
3. If the active channel has a transfer and is eligible, it is granted and its
   bursts left decrease by one. When they reach zero the transfer ends and the
   round-robin pointer moves to the channel after it.
4. Otherwise the first eligible channel at or after the round-robin pointer,
   in increasing order and wrapping at N, other than the active channel, is
   granted, and the round-robin pointer moves to the channel after it. If no
   transfer is active, that channel starts one: it becomes the active channel
   with the active configuration loaded at that enable (see Channel state), and
   its bursts left are the transfer count less one (a count of one ends the transfer at once). If a transfer is active
   (its channel is staging), the grant is a single fill burst that leaves the
   granted channel's transfer state alone.

At most one burst is granted per frame enable. A granted burst of channel c
covers ``min(active burst size, K - P)`` bytes starting at P.

Pending and overflow
~~~~~~~~~~~~~~~~~~~~

At a frame enable at which one or more new packets of a channel become visible
(a request), the channel's pending flag is set. A grant to the channel at the
same or a later enable clears it. A request that finds the pending flag still
set and no grant at that enable sets the sticky overflow flag and counts one
overflow. Software clears the overflow flag by writing one to it.

Priority reset
~~~~~~~~~~~~~~

A priority reset (``CONTROL`` bit 1) written in cycle t_w (see Resets) becomes
pending at the first frame enable after t_w and stops new grants. At the first
frame enable at which no burst is staging, the active transfer ends, the
round-robin pointer is set to channel 0 and the pending state clears, before
that enable's grant decision. Bursts already
granted complete and are emitted first.

Staging engine
--------------

A granted burst is read from the banks, or from the ingest's queued and partly
filled words, into a ring of staging words, and is described by one entry of a
staging queue. Every ring word holds a (72,64) SEC-DED codeword: the engine
encodes the corrected word that it receives and corrects it again when it
reads the word back for the frame builder. Errors found in that read are
counted as described under Ring errors.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - ring words
     - 64
   * - queue entries
     - 8
   * - words of a burst, w
     - ``((S mod 8) + L + 7) / 8`` for L bytes from pointer S, 1 to 17
   * - completion
     - fifth frame enable after the grant
   * - free ring words needed for a grant
     - 17
   * - read backlog allowed at a grant
     - 16 words

Allocation and release
~~~~~~~~~~~~~~~~~~~~~~

A burst is held from its grant until it is released. At the grant it takes the
next queue entry and the w ring words that follow the last word of the burst
granted before it, wrapping from word 63 to word 0. The queue and the ring are
therefore first in, first out, in grant order. The first burst granted after
``rst_ni``, or after the enable of an uplink core reset, takes ring word 0 and
queue entry 0 onward.

A burst is released in the cycle in which the frame builder takes the last
byte of its record, or of the marker that follows a cut or damaged record. Its queue entry
and its w ring words are then free. A resource released in a cycle before a
frame enable is free at that enable. The frame builder takes no bytes in the
cycle of a frame enable, so a burst released while the payload of enable n is
built is free at enable n + 1.

Room
~~~~

The engine has room at a frame enable if, in the state at that enable, fewer
than 8 bursts are held, at least 17 ring words are free and the read backlog is
at most 16 words. The grant rule grants nothing at an enable without room.
Because 17 words is the largest burst (128 bytes from byte 7 of a word), room
does not depend on which channel the grant rule picks, and a grant never waits
for the ring to fit one particular burst.

Reads and the read backlog
~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine requests one word per cycle, in grant order and, within a burst, in
stream order: from the word holding the burst's first byte, wrapping at the end
of the channel's region. The first word of a burst granted at enable n is
requested in cycle 9n + 5, or, if words of earlier bursts are still to be
requested then, in the cycle after the last of them. The engine requests a word
in every cycle in which one is waiting.

The read backlog ``B_n`` at enable n is the number of words of bursts granted
before enable n that are requested in cycle 9n + 5 or later. With ``w_n`` the
words of the burst granted at enable n (0 if none),
``B_(n+1) = max(0, B_n + w_n - 9)``. B is 0 at the first enable after
``rst_ni`` and at the enable T of an uplink core reset. A burst granted at
enable n therefore has its last word requested by cycle 9n + 37, which
leaves time for the three-cycle read, the packet-start scan and loading the
record head before its completion at cycle 9n + 45.

Completion
~~~~~~~~~~

A burst granted at enable n completes at enable n + 5, before the grant
decision at that enable. Its channel's read pointer advances by the burst
length, or is set by a cut as below, and ``pkt_left`` and ``since_flag`` take
their values after the burst. Its records are ready for the frame builder from
that enable, so the payload of enable n + 5 can carry them. Record selection
takes the records of the oldest held burst, and only once it has completed.

Sizes
~~~~~

At 32-byte bursts with every channel backlogged, a record of 35 or 36 bytes
fills 1.35 frames, so about 0.74 bursts leave per frame. A burst is held for
the five frames of staging, the frames in which its record is sent and up to
one frame until its release is seen, about 7.4 frames in all. The link keeps
sending channel data if enough bursts are held to cover that time, about 5.5
bursts, and eight entries leave two to spare. A 32-byte burst takes at most 5
words, so the entries bind before the ring.

At 128-byte bursts a record fills about 5 frames and three bursts of 17 words
cover the 11 frames of holding one burst, with one being sent, one ready and
one staging. 64 words hold three of them, and the fourth waits for 17 free
words. At 64 bytes up to six bursts of 9 words are held, where four are needed.
The read backlog binds only for bursts of more than 9 words granted at
consecutive enables. At 128 bytes the ring binds first, but bursts of 17, 17 and
13 words granted at enables n, n + 1 and n + 2 leave 17 ring words free and
``B = 20``, so only the backlog stops a grant at n + 3. A 17-word burst granted
there would have its last word requested in cycle 9(n + 3) + 41, too late for
the scan and the record head before its completion.

These figures assume the standard code. In FEC8 the link drains 18 bytes a
frame, so records leave more slowly and fewer held bursts keep it busy. A
record of 35 or 36 bytes fills two frames, one burst is held for about 8
frames, and four entries cover that time. A record of 131 or 132 bytes fills
7.3 frames, one burst is held for about 13 frames, and two bursts cover that
time where the ring holds three. The room, backlog and release rules are the
same in both codes.

Packet starts
~~~~~~~~~~~~~

A burst contains a packet start if ``pkt_left < length``. Its record carries the
start flag if it contains a packet start and ``since_flag`` is 7. The start
offset is then ``pkt_left``. After the record, ``since_flag`` is 0 if the flag
was set and ``min(since_flag + 1, 7)`` otherwise, and ``pkt_left`` is the
number of bytes after the burst before the next length byte, found by following
the length bytes through the burst.

Double-bit error cut
~~~~~~~~~~~~~~~~~~~~

If a word of the burst has a double-bit error, the record is cut before the
first such word: its length becomes the number of burst bytes in the words
before it (a cut to zero bytes sends no data record). Every word of the burst
is still read, and each error in it, before or after the cut, is counted in
``SRAM_SBE`` or ``SRAM_DED``. A marker record with reason ``0x01`` follows the
cut record from the same burst, and carries the number of bytes dropped,
``K_g - (start + cut length)``, where ``K_g`` is the commit pointer seen at the
grant. Records of other sources may be selected between the cut record and its
marker, but no record of a later burst. At completion the channel's read
pointer is set to ``K_g``, ``pkt_left`` to 0 and ``since_flag`` to 7. The start
flag of a cut record is decided with its cut length. The cut burst keeps its
entry and all w of its ring words until its marker has been taken.

Ring errors
~~~~~~~~~~~

The engine reads each ring word of a burst back once. The words of a burst are
numbered from 0, the word holding its first byte. Words 0 and 1 are read when
the engine loads the burst's record for the frame builder. That is the cycle in
which the burst ahead of it is released, if all its words have been written to
the ring and scanned by then, and otherwise a later cycle, no later than its
completion enable. Word k, for k of 2 or more, is read in the cycle of a take of
the frame builder that does not end the record and moves the byte position
``(S mod 8) + taken``, where taken counts the record bytes taken before, from
word k - 2 into word k - 1.

A word read in cycle t with a nonzero syndrome makes the staging unit (unit 3)
disagree in cycle t + 1, and its ``SEU_*`` counter (``0x0023``) advances once.
Two such words read in one cycle count once. A word is counted only if it holds
bytes of the record (of the cut length for a cut record). The reads of words
past the last record byte and every read in the cycle of an uplink core reset
count nothing.

A single-bit error is corrected and the record's bytes are unchanged. A word
with a double-bit error cannot be corrected, and its 64 data bits are sent as
stored. The record can no longer be cut, because its length has gone out before
words 2 and later are read, so the record is marked damaged instead. A word
damages the record only if it holds bytes of the record (of the cut length for
a cut record). A double-bit error in a word read past the last record byte, or
read in the cycle of an uplink core reset, damages nothing.

A damaged record is followed by a marker with reason ``0x04``. It is selected
like the marker that follows a cut record: records of other sources may come
between, no record of a later burst comes before it, and the burst keeps its
queue entry and its ring words until the marker has been taken. The damage is
found while the record is sent, but because the burst stays the oldest held
burst, step 5 of record selection chooses its marker at the first boundary
after the record at which steps 1 to 4 choose nothing. A record that
is both cut and damaged is followed by this one marker only, which carries the
bytes dropped by the cut. The marker of a damaged record that was not cut
carries zero bytes dropped. Damage changes neither the record's length and
start flag nor the channel's ``pkt_left``, ``since_flag`` and read pointer,
which were settled at completion.

A channel is flag-due from the cycle after a word of one of its records is
found damaged. A data record of a flag-due channel that is loaded for the frame
builder and contains a packet start (judged on its cut length for a cut
record) carries the start flag, with the start offset ``pkt_left`` as it was
at the start of its burst, whatever ``since_flag`` was at its completion. The
channel is no longer flag-due from the cycle after that load. A record loaded
in the cycle in which the channel becomes flag-due is not affected, which
cannot happen at the channel's own next record, because that record is loaded
only after the damaged burst is released. The forced flag adds the start
offset byte to the record header and changes neither ``since_flag`` nor
``pkt_left``. A record that carries the flag anyway, because ``since_flag``
was 7, also ends the flag-due state. If a word read at that load is itself
found damaged, the channel stays flag-due. A reset of the channel at T' and an
uplink core reset at T clear the flag-due state from T' + 1 (T + 1), a damage
found in cycle T - 1 included, and ``rst_ni`` clears it at once. These clears
cannot be seen at the ports, because after each reset the channel's next data
record carries the start flag from ``since_flag`` 7.

Damage is a protection against two upsets in one ring word while its burst is
held, which is outside the single-upset model of the block. What the back end
does with the marker is given under Back-end rules.

Resets of held bursts
~~~~~~~~~~~~~~~~~~~~~

An uplink core reset at enable T discards every held burst, staging or ready:
the queue and the ring are empty and the read backlog is 0 from T on, and no
burst granted before T completes. The engine makes no request after cycle T
and drops the data of every request made up to T, whose errors are still
counted. A channel reset never removes a held burst. It waits until the channel
holds none, as described under Resets, and other channels' bursts go on
meanwhile. A priority reset waits only for the bursts
staging, and bursts already ready stay queued and are sent in order.

Uplink record stream
--------------------

The uplink payload is a continuous byte stream of records, packed across frame
boundaries. A frame carries 26 bytes of it in the standard code and 18 in FEC8
(see Codes). A code change takes the next bytes of the same stream, so a record
may span the change and no record is moved.

Record header
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Byte
     - Content
   * - 0
     - tag: bits 7:6 kind, bit 5 start flag, bits 4:0 channel
   * - 1
     - payload length in bytes, 0 to 255
   * - 2
     - start offset, present only when the start flag is set
   * - last
     - CRC-8 over the preceding header bytes

The CRC-8 has polynomial ``0x07``, initial value ``0xFF``, no reflection and no
final inversion (check value ``0xFB``).

.. list-table::
   :header-rows: 1

   * - Kind
     - Code
     - Channel field
     - Payload
   * - idle
     - 0
     - 0
     - none, length 0 (bytes ``00 00 D7``)
   * - data
     - 1
     - channel
     - channel bytes, 1 to 128
   * - marker
     - 2
     - channel
     - reason, bytes dropped (16 bits, high byte first)
   * - priority
     - 3
     - 0
     - one priority message

Marker reasons are ``0x01`` double-bit error in a bank word, ``0x02`` channel
reset, ``0x03`` uplink core reset and ``0x04`` double-bit error in a staging
ring word. A marker that was in flight at an uplink core reset before its
reason byte was sent carries reason ``0x00`` and zero bytes dropped (see
Uplink core reset). The start flag is only ever set on data records.

Record selection
~~~~~~~~~~~~~~~~

The record that begins in the payload built for frame enable n is chosen from
the state sampled at enable n, less what earlier records of the same payload
took. At each record boundary the next record is, in this order:

1. the code announcement, if one is loaded and available (see Code changes);
2. a pending core-reset marker, lowest channel first;
3. the oldest queued priority message;
4. a pending channel-reset marker, lowest channel first;
5. the next record of the oldest held burst, once that burst has completed (a
   data record, or the marker that follows a cut or damaged record);
6. an idle record.

A priority message queued in cycle t is available from the first enable after
t. A burst is ready from the enable at which its staging completes. Whenever a
priority record (a code announcement included) is chosen while a staged record
was ready, the channel of that staged record is shown as the saved channel in
``SCHED_STATUS``. The saved channel stays shown, with bit 13 set, until the
next staged record is chosen. An uplink core reset clears it.

Channel-data share
~~~~~~~~~~~~~~~~~~

The record overhead is paid per record, not per frame, so data records take
the same share of the stream in both codes. With every channel
backlogged at a burst size of 128, every data record carries 128 bytes behind a
three-byte header, and the start offset adds a fourth byte to at most one in
eight records of each channel (``since_flag``), which bounds the share of data
records at 128 / 131.125 = 97.62%. A status record of 10 bytes every 1,024
frames takes 0.04% of the stream in the standard code and 0.05% in FEC8, which
leaves at least 97.58% and 97.56% for channel data. At the 64-frame floor of
``STATUS_INTERVAL`` the bound falls to 97.03% in the standard code and 96.77%
in FEC8. The 97% target is measured with the status interval at its reset
value.

Back-end rules
~~~~~~~~~~~~~~

The back end follows each channel's packets through its data records by their
length bytes, and uses the start flag and offset to find a packet start after
a loss. Every burst gives at most one data record and at most one marker with
reason ``0x01`` or ``0x04``, in that order, and no record of a later burst
comes before them. Among the data records and the markers of these two
reasons, the one that follows a data record is therefore either the marker of
the same burst or a record of a later burst. An idle record is chosen only
when no marker is due. The packets that end in a data record are whole once
the next data record, marker with reason ``0x01``, or idle record has been
seen. They are discarded if a marker with reason ``0x04`` or ``0x03`` comes
first.

On a marker with reason ``0x01`` or ``0x02`` the back end discards the
channel's packet in progress and expects the channel's next data to begin at a
packet start. On the markers with reason ``0x03`` it does the same for every
channel and also discards every packet that is not yet whole, because the data
record in flight at an uplink core reset is completed with zero bytes and the
marker of a damaged record that has not begun is dropped with its burst. On a marker with reason ``0x04`` it discards every packet with a
byte in the damaged record, and the channel's data after that record up to its
next data record with the start flag, because a length byte in the damaged
bytes cannot be trusted. The channel is flag-due after the damage (see Ring
errors), so that record is the channel's next data record that contains a
packet start, and the data skipped before it belongs to the packet in
progress at the end of the damaged record. The packets lost to a damaged
record are therefore exactly those with a byte in it.

A marker with reason ``0x00`` has lost its reason and its count of bytes
dropped to an uplink core reset. The back end takes it as a loss on its
channel and settles no held packet on it. The markers with reason ``0x03`` of
that core reset follow it, with at most a code announcement between, and they
restart every channel and discard every packet that is not yet whole. A data
record, an idle record or any other marker between a marker with reason
``0x00`` and the next marker with reason ``0x03`` is a stream error.

Payload modes
~~~~~~~~~~~~~

``UP_MODE`` selects the payload of each frame, changing only at frame enables
and never while a code change is pending (see Code changes). A mode loaded at
enable n applies from the payload built for enable n. In record mode the
payload is the record stream. In PRBS mode every payload bit (208 a frame in
the standard code, 144 in FEC8) comes from a PRBS-31 generator (x^31 + x^28 +
1), MSB of byte 0 first: every bit is the XOR of the bits 28 and 31 before it,
with 31 ones before the first bit on entering the mode. The generator runs on
from frame to frame and across a code change. In loopback mode bytes 0 to 5 of
the payload built for enable n hold the 48 descrambled data bits of the last
good downlink frame whose t_last is at most 9n - 2 (user bits first), and the
remaining bytes (6 to 25, or 6 to 17 in FEC8) are zero. Outside record mode
the record stream pauses, with no record chosen or emitted, and resumes where
it stopped.

Uplink frame
------------

Timing
~~~~~~

The payload built for frame enable n is sent in uplink frame n + 1, which starts
in cycle 9n + 18. Uplink frame 0 carries 26 zero payload bytes in the standard
code. This timing is the same in both codes and across a code change.

Codes
~~~~~

The uplink uses one of two codes, chosen per payload as given under Code
changes. Both send two interleaved 17-byte codewords behind a 16-bit header.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Standard
     - FEC8
   * - code value (``UP_CODE``)
     - 0
     - 1
   * - payload bytes per frame
     - 26
     - 18
   * - payload rate
     - 8.32 Gb/s
     - 5.76 Gb/s
   * - codeword
     - RS(17,13)
     - RS(17,9)
   * - data bytes k and parity bytes 17 - k per codeword
     - 13 and 4
     - 9 and 8
   * - generator roots
     - alpha^0 to alpha^3
     - alpha^0 to alpha^7
   * - g(x) coefficients, x^(17 - k) first
     - 01 0F 36 78 40
     - 01 FF 0B 51 36 EF AD C8 18
   * - header
     - ``0xF628``
     - ``0xF990``
   * - longest burst corrected
     - 25 bits
     - 57 bits

Encoding
~~~~~~~~

1. The 8D payload bits (D payload bytes) are scrambled, MSB of byte 0 first,
   by the self-synchronizing scrambler x^58 + x^39 + 1: each output bit is the
   input bit XOR the output bits 39 and 58 positions earlier. The scrambler's
   history carries over from frame to frame, across a code change too, and is
   all ones after reset.
2. Scrambled byte i goes to codeword A if i is even and to codeword B if i is
   odd, giving k = D / 2 data bytes each, in order.
3. Each codeword is a systematic Reed-Solomon codeword of 17 symbols over
   GF(2^8) with field polynomial x^8 + x^4 + x^3 + x^2 + 1 and generator
   polynomial g(x), the product of (x + alpha^j) over the code's roots
   (alpha = 2). Symbol 0 is the highest-degree symbol. Symbols 0 to k - 1 are
   the k data bytes in order, and symbols k to 16 are the coefficients of the
   remainder of x^(17 - k) d(x) divided by g(x), highest degree first, where
   d(x) has the data bytes as coefficients, symbol 0 the highest.
4. The frame is the code's 16-bit header, unscrambled, followed by A0, B0, A1,
   B1 to A16, B16 (Aj is symbol j of codeword A): 36 bytes.
5. Word w (0 to 8) of the frame carries bytes 4w to 4w + 3, byte 4w in bits
   31:24. Word 0 goes out in the cycle with ``up_frame_o`` high.

Scrambling starts with uplink frame 0, so the history after reset first
scrambles frame 0's zero payload.

Byte interleaving spreads a burst of up to 25 bits over at most two symbols of
each codeword, and a burst of up to 57 bits over at most four, so each code
corrects the burst given in the table. The header is outside both codes. Every
FEC8 codeword is also a codeword of the standard code, because the standard
generator divides the FEC8 one, so a receiver must never take a frame's code
from its header alone.

Uplink header choice
~~~~~~~~~~~~~~~~~~~~

The two headers differ in 8 of their 16 bits. A 16-bit window that overlaps a
header at a shift of s bits (1 to 15, the window starting before or after the
header) holds 16 - s header bits, and the table gives the fewest of those bits
that differ from the header named in the column. The data bits in the rest of
the window can match anything, so these are the minimum distances for any
data.

.. list-table::
   :header-rows: 1

   * - Window overlaps
     - Compared with
     - Shift 1 to 15
     - Minimum
   * - ``0xF628``
     - ``0xF628``
     - 7 6 7 5 5 5 4 6 4 3 3 3 3 2 1
     - 4 at shifts 1 to 9, 3 at 10 to 12
   * - ``0xF990``
     - ``0xF990``
     - 5 8 5 4 6 6 4 4 4 4 4 4 3 2 1
     - 4 at shifts 1 to 12
   * - ``0xF628``
     - ``0xF990``
     - 3 4 5 6 4 3 5 4 3 3 3 3 3 2 1
     - 3 at shifts 1 to 12
   * - ``0xF990``
     - ``0xF628``
     - 3 4 5 6 4 3 5 4 3 3 3 3 3 2 1
     - 3 at shifts 1 to 12

At shifts 13 to 15 every overlapping bit differs in all four cases. So every
window that overlaps either header at another shift differs from both headers
in at least min(3, 16 - s) bits, which is the figure of ``0xF628`` against
itself at its worst shifts. No value at distance 8 or more from ``0xF628``
matches the figures of ``0xF628`` shift by shift against both headers, so the
rule adopted is min(3, 16 - s) against both. Three values meet it (``0xF950``,
``0xF990`` and ``0xF9C0``), with equal sums of distances, and ``0xF990`` is
used.

Code changes
~~~~~~~~~~~~

The frame number is a 16-bit count of frame enables. It is 0 at enable 0 after
``rst_ni``, advances by one at every enable and wraps from 65535 to 0, so
enable n has frame number n mod 65536. Payload n, the payload built for enable
n, has the frame number of enable n. Only ``rst_ni`` resets the count.

The code in force, any pending change (its code and its switch frame F) and the
active ``UP_MODE`` are examined at every frame enable n, in this order:

1. If a change is pending and the frame number of n is F, the pending code
   comes into force and the change is no longer pending. Payload n is the
   first in the new code, so uplink frame n + 1 is the first to carry its
   header and parity.
2. If no change is pending, ``UP_MODE`` loads its shadow value. While a change
   is pending the active mode is held, and a mode written meanwhile loads at
   the switch enable F, after step 1.
3. If no change is pending, the active mode is record mode and ``UP_CODE``
   bit 0 (the requested code) differs from the code in force, a change to the
   requested code becomes pending with F = (n + 16) mod 65536, and its
   announcement is loaded into the announcement register in cycle 9n + 1.

A write of ``UP_CODE`` whose register access is in cycle w is therefore acted
on at the first frame enable after w at which no change is pending and the
mode is record mode, and the switch comes 16 frames later. A write of the code
in force, with no change pending, changes nothing and sends no announcement.
A write made while a change is pending never replaces it, because its
announcement may already be on the link. It is compared again at the switch
enable F, after the switch, so a write back to the old code becomes a second
change with switch frame F + 16 and an announcement of its own, and a write of
the pending code changes nothing. A write made outside record mode waits for
record mode, and the code in force does not change while the payload carries
no records.

The announcement is a priority message (see Priority messages). It is loaded
in cycle 9n + 1 after the enable n that set the change pending, so like a
queued message it is available from enable n + 1. It is held in its own
register beside the priority queue and never meets a full queue or waits
behind queued messages or core-reset markers. When the frame builder chooses
its record, it copies the message whole, with the frame number S of the
payload in which the record begins written into it, as it copies a queued
message. A new announcement is loaded only at an enable with no change
pending, after the previous announcement has been sent, so the two never
meet.

The lead time of 16 frames covers the longest wait of the announcement with
seven frames to spare for the receiver. The announcement becomes available at
enable n + 1 and is chosen at the first record boundary, because record
selection puts it first. In the worst case a 132-byte data record began in the
last byte of payload n, and its other 131 bytes fill payloads n + 1 to n + 7
and five bytes of payload n + 8 in FEC8 (or payloads n + 1 to n + 5 and one
byte of n + 6 in the standard code). An uplink core reset does not lengthen
the wait, because the record in flight keeps its length and its markers come
after the announcement. The nine bytes of the announcement's record then end
in payload n + 8, and payloads n + 9 to n + 15 pass before payload n + 16, the
first in the new code. The mode stays record mode while the change is
pending, so the announcement is always sent whole before its switch.

A change that is pending, and its announcement, are cleared by ``rst_ni``
only, which also sets the code in force and the requested code to standard.
An uplink core reset, the watchdog's included, keeps the code in force, the
pending change, the announcement and the frame number. An announcement still
to be sent at the core reset goes out ahead of the core-reset markers, and one
in flight completes like any priority record. A priority reset and a channel
reset change none of them.

The code schedule's voted cells (frame number, code in force, pending change
and announcement register) belong to the frame builder (unit 4) for
``SEU_*`` counting.

Receiver rules
~~~~~~~~~~~~~~

A receiver decodes each frame in the code of its schedule. The schedule starts
in the standard code at uplink frame 0. An announcement whose record begins in
payload m sets the schedule to the announced code from payload
m + ((F - S) mod 65536), where S is the frame number written into the message,
and replaces any earlier announced change not yet reached. The announced
frame number F gives the same payload to a receiver that counts frame numbers
from reset. Because the announcement ends at least seven frames before its
switch, the receiver has parsed it before the first frame in the new code.

A frame whose header is not exactly the header of its scheduled code is counted
as a header error and is still decoded in the scheduled code. A receiver that
missed an announcement falls back on the headers: when four consecutive frames
carry exactly the header of the other code, the schedule takes that code from
the frame after the last frame that carried exactly the header of the
scheduled code, and every frame from there on is decoded again in the new
code, with the descrambler history, the records parsed from those frames and
their header errors withdrawn and taken again. The fallback supersedes every
announced change whose switch payload is at or before the frame from which it
decodes again, and an announced change with a later switch payload stays in
place. One damaged header therefore costs a count and never
changes the code, and a header burst on the first frames after a missed switch
cannot hide the switch frame.

``fel.py decode`` applies these rules to a capture that starts with uplink
frame 0. It keeps every decoded frame and its descrambler history, so that a
fallback can decode again from any earlier frame. It reports header errors
(against the code each frame is finally decoded in), corrected and
uncorrectable codewords per code, and code changes with the frame at which
each took effect and whether it came from an announcement or from the
fallback.

Uplink check unit
-----------------

The check unit decodes the uplink as a back end would, for self-test of the
encoder, the serializer and the link. It is off the data path, so nothing it
does changes ``up_data_o``, ``up_frame_o`` or any other output. Its results
are read through its own registers. It takes its words from one of two
sources:

.. list-table::
   :header-rows: 1

   * - Source
     - ``CHECK_CONTROL`` bit 1
     - Word taken in cycle t
     - Frame phase and code
   * - internal
     - 0
     - the value of ``up_data_o`` in cycle t
     - word 0 in every cycle with ``up_frame_o`` high, code of its payload
   * - loopback
     - 1
     - the value of ``up_loop_i`` in cycle t
     - found from the headers

``up_loop_i`` is meant for the serializer's parallel loopback: words aligned
as on ``up_data_o`` but delayed by an unknown number of cycles. The unit's
datapath (its word buffer, syndromes, solver, error search, correction,
descrambler and payload checks) is not triplicated, because it never reaches
the uplink. It is the only logic of the block that is neither voted nor held
as SEC-DED words, and its flops take the majority of the three synchronized
resets, like the SEC-DED holding registers. Its control state and its
counters are voted cells.

Activity
~~~~~~~~

``CHECK_CONTROL`` (except bit 8), ``CHECK_PATTERN_HI``, ``CHECK_PATTERN_LO``
and ``CHECK_MASK`` are shadow registers. The active copies load at the first
frame enable e after the write access (9e > w for an access in cycle w) and
are used from cycle 9e + 1.

The unit is active in cycle c if the active enable (bit 0) is set in cycles c -
1 and c and the active source is the same in both. In every other cycle it is
held in reset: at the edge that ends that cycle every frame in flight is
dropped, the finder is unlocked without a lock loss and with every count at
zero, and the stream of checked bits is broken. The counters, the code field of
``CHECK_STATUS`` and an injection arm (see Internal source) keep their values.
An enable or a source change loaded at enable e therefore makes cycle 9e + 2
the first active cycle, and a disable loaded at enable d makes cycle 9d the
last one. No port or register of the block is affected by the unit's resets,
and the unit ignores its source while it is not active.

A frame is taken if the finder is locked at its header (the locking word
counts as locked, the unlocking header does not, see below) and all nine of
its words are taken in active cycles. Its results are
counted in cycle t0 + 54, where t0 is the cycle of its word 0, if the unit is
active in every cycle from t0 to t0 + 54. This latency of 54 cycles is the
same for both sources and both codes. The frame is then counted.

Internal source
~~~~~~~~~~~~~~~

Uplink frame m begins in cycle 9m + 9 (see Timing), so on the internal source
word 0 of frame m is in cycle 9m + 9, and every frame whose nine words are
taken is taken. Frame 0 is never taken, because the first active cycle is 11
at the earliest. The frame's code is the code of the
payload it carries, as chosen under Code changes, so the unit follows every
code change exactly. The finder is locked at phase 0 from the cycle after the
first word 0 taken, until the unit is held in reset.

Error injection applies to the internal source only. A frame whose word 0 is
in cycle t0 is injected if the active ``CHECK_CONTROL`` bit 2 is set in cycle
t0, or if it is the armed frame. Word w of an injected frame is taken XOR the
pattern (``CHECK_PATTERN_HI`` in bits 31:16 and ``CHECK_PATTERN_LO`` in bits
15:0) if bit w of ``CHECK_MASK`` is set, with the active values of cycle t0.
A write of ``CHECK_CONTROL`` with bit 8 set, whose access is in cycle w, arms
the frame whose word 0 is in cycle 9(e + 1), where e is the first frame enable
after w. The arm is held in a voted cell until that cycle, also while the unit
is held in reset, and only ``rst_ni`` clears it earlier. If that frame is not
taken on the internal source, nothing is injected. A write that sets bit 0 and
bit 8 together on the internal source therefore injects into the first frame
taken. Every arming write arms the frame of its own enable, so writes before
two different enables arm two frames, and two writes before one enable arm
one frame. The pattern acts after ``up_data_o`` is sampled, so the
uplink never sees it.

Frame finder
~~~~~~~~~~~~

On the loopback source the finder hunts for the headers. The phase of a word
taken in cycle t is t mod 9. While unlocked, the finder keeps for each phase
the number of consecutive taken words of that phase whose bits 31:16 are
exactly ``0xF628`` or ``0xF990``. A word that is not exactly one of the two
sets the count of its phase to zero. The word that brings a count to four locks
the finder at its phase. That word is word 0 of the first taken frame, and
every count is set to zero. If the finder is hunting in an active cycle t1 and
the words of cycles t1, t1 + 9, t1 + 18 and t1 + 27 are exact headers, it is
locked in cycle t1 + 28, at that phase or another, whatever the other words
hold and provided the unit stays active. On a clean stream whose first word is
taken in cycle s it is therefore locked in cycle s + 36 at the latest.

While locked at phase p, the word of every cycle t with t mod 9 = p is the
header of a frame, and the eight words after it are its words 1 to 8. Each
header is classed as standard (exactly ``0xF628``), FEC8 (exactly
``0xF990``), near (not exact, but at most three bits differ from one of the
two headers) or neither. The two headers differ in eight bits, so no header is
near both. A header that is neither adds one to a miss count, and any other
header sets the count to zero. The header that brings the count to four
unlocks the finder. Its frame is not taken, ``CHECK_LOCK_LOSS`` advances in
the cycle of that header, and the hunt starts in the next cycle with every
count at zero. The three frames with the earlier misses are taken. A word
dropped or repeated by the source moves the phase, so the finder unlocks
after four frames or more and locks again at the new phase within the bound
above. It takes more than four when a word at the old phase happens to be
near a header, which restarts the miss count (about 2% of data words).

``CHECK_STATUS`` bit 0 is high from the cycle after a locking word up to and
including the cycle of the unlocking header or the next cycle held in reset,
and bits 7:4 hold the phase while bit 0 is high and zero otherwise. The header
classes are formed from the source word in the cycle in which it is taken
(from ``up_loop_i`` within the input delay that the constraints give every
input) and, with the finder's state, held in voted cells, so an upset of the
unit's unvoted word register never moves the lock or the code.

Code of a frame on the loopback source
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit sees no code announcement on the loopback source, so it takes the
code from the headers with a persistence rule that looks two frames ahead.
The first frame after a lock takes the code of its own header. Every later
frame k takes the code of frame k - 1, unless both of the following hold, in
which case it takes the other code X:

1. the header of frame k is not exactly the header of the code of frame k - 1;
2. at least two of the headers of frames k, k + 1 and k + 2 are exactly the
   header of X.

Headers of frames k + 1 and k + 2 that the finder does not examine while
locked count as not exact. One damaged header therefore never changes the
code, and a change is followed from its first frame even when one of the first
three headers in the new code is damaged. Three cases cost more than a count:

- A damaged header on the last frame before a change makes that frame decoded
  in the new code, as the back end's fallback rule does (see Receiver rules).
- A burst that turns the header two frames before a change exactly into the
  new header makes both frames before the change decoded in the new code. The
  back end's fallback decodes both correctly.
- A burst that turns the first header of the new code exactly into the old
  header makes that frame decoded in the old code.

A burst must flip the eight bits in which the headers differ, within bits 11
to 3, for either exact case.

Decoding
~~~~~~~~

Each codeword of a taken frame is decoded in the frame's code with bounded
distance t = 2 in the standard code and t = 4 in FEC8. A codeword within t
symbols of the received word is corrected to it. Any other received word is
uncorrectable and is passed on as received. The outcome of every frame is
therefore fixed by its received bytes and its code alone.

The payload of a taken frame is its D data bytes (26 or 18), byte i being
symbol i / 2 of codeword A for even i and of codeword B for odd i, after
correction. The payloads of taken frames form a bit stream, MSB of byte 0
first. Two taken frames are consecutive in the stream if the word 0 of the
second is nine cycles after that of the first. Any other frame boundary is a
gap.

The unit descrambles the stream with its own self-synchronizing descrambler
(x^58 + x^39 + 1), each output bit being the stream bit XOR the stream bits 39
and 58 positions earlier. An output bit is valid if the 58 bits before it lie
in the stream since the last gap. Invalid bits are neither compared nor
checked.

Payload checks
~~~~~~~~~~~~~~

On the internal source every valid descrambled bit of a taken frame is
compared with the same bit of the payload that the frame builder built for the
frame (payload n for uplink frame n + 1). Each bit that differs adds one to
``CHECK_COMPARE``. This checks the scrambler, the encoders and the gearbox end
to end in every payload mode.

A frame is PRBS-checked if the active ``CHECK_CONTROL`` bit 3 is set in the
cycle of its word 0. A valid descrambled bit is checked if it and the 31 bits
before it are valid and lie in consecutive PRBS-checked frames with no gap.
A checked bit is in error if it differs from the XOR of the descrambled bits 28
and 31 positions earlier, as in the PRBS-31 payload mode, and each error adds
one to ``CHECK_PRBS``. The check applies on either source.

Counters and status
~~~~~~~~~~~~~~~~~~~

In cycle t0 + 54 a counted frame adds to the counters as follows. Every
counter is 16 bits and saturates at ``0xFFFF`` (an addition that would pass it
leaves ``0xFFFF``). Only ``rst_ni`` and a write to the counter itself clear
it. A clear and an addition in one cycle leave zero. An addition or a clear
in cycle t is seen by a read whose access is in cycle t + 1 or later, and a
read whose access is in cycle t returns the value before it.

.. list-table::
   :header-rows: 1

   * - Counter
     - Added per counted frame
   * - ``CHECK_FRAMES``
     - one
   * - ``CHECK_HEADER``
     - one if its header is not exactly the header of its code
   * - ``CHECK_CORRECTED``
     - its codewords corrected with one or more symbols changed (0 to 2)
   * - ``CHECK_SYMBOLS``
     - the symbols changed in its corrected codewords (0 to 8)
   * - ``CHECK_UNCORRECTABLE``
     - its uncorrectable codewords (0 to 2)
   * - ``CHECK_COMPARE``
     - its valid payload bits that differ from the frame builder's, internal
       source only (0 to 208)
   * - ``CHECK_PRBS``
     - its checked bits in error (0 to 208)
   * - ``CHECK_LOCK_LOSS``
     - nothing, because it advances by one in the cycle of each unlocking
       header

``CHECK_STATUS`` bit 1 takes the code of each counted frame in cycle t0 + 54,
so it shows the code of the last counted frame from cycle t0 + 55. Bit 2,
read in cycle t, is high if the unit is active in cycle t.

Upsets in the check unit
~~~~~~~~~~~~~~~~~~~~~~~~

The voted cells of the unit belong to unit 12 for ``SEU_*`` counting
(``SEU_CHECK``). An upset of one copy is masked and counted like any other.
An upset of an unvoted datapath flop can change the counts of at most two
consecutive counted frames: every such flop holds bytes or results of one
frame, except the descrambler and PRBS history, which reaches 89 bits into the
next frame. It never changes the uplink, the counting of frames, the lock
state or any other unit.

Priority messages
-----------------

.. list-table::
   :header-rows: 1

   * - Message
     - Bytes
     - Content
   * - reply
     - 8
     - ``0x01``, sequence number, command, address high, address low, data
       high, data low, status
   * - status
     - 7
     - ``0x02``, status sequence number, frame number high, frame number low,
       flags, switch frame high, switch frame low
   * - code announcement
     - 6
     - ``0x03``, code (``0x00`` standard, ``0x01`` FEC8), switch frame F high,
       F low, send frame S high, S low
   * - damaged
     - 8
     - ``0x00``, seven bytes as stored (see Poisoned words)

A reply echoes the request's sequence number, command and address. Its data is
the value written, or the value read. Its status is one of these.

.. list-table::
   :header-rows: 1

   * - Status
     - Meaning
   * - ``0x00``
     - executed
   * - ``0x01``
     - the address holds no register (a read returns zero and a write has no
       effect)
   * - ``0x02``
     - write refused because the configuration broadcast is busy (see Busy and
       refused writes)
   * - ``0x03``
     - write of ``BCAST_BUNCH`` refused because the bunch count is
       ``orbit_length`` or more

A status message is queued at frame enable n when the status timer reaches the
active ``STATUS_INTERVAL`` less one. The decision at enable n uses the active
interval as it was before that enable's load, so a newly written interval counts
from the following enable. The timer counts frame enables from zero
after ``rst_ni``, restarts at zero after queueing, and queues whenever it is at
or above the interval less one, so with an unchanged interval I, messages are
queued at enables I - 1, 2I - 1, 3I - 1 and so on. Its frame number is that
of enable n (see Code changes). The status sequence number counts status messages from zero after
``rst_ni``, including those dropped on a full queue.

.. list-table::
   :header-rows: 1

   * - Flag bit
     - Meaning
   * - 0
     - ``dl_locked_o`` in the cycle of enable n
   * - 1
     - ``seu_alarm_o`` in the cycle of enable n
   * - 2
     - code of payload n (0 standard, 1 FEC8)
   * - 3
     - a code change is pending after the steps of enable n
   * - 4
     - code of the pending change, 0 while none is pending
   * - 5
     - clock alarm of the clock-phase monitor in the cycle of enable n
   * - 7:6
     - zero

The switch frame bytes hold F of the pending change, and zero while none is
pending.

A code announcement is loaded, stamped with S and sent as given under Code
changes.

The queue holds six messages. A message that finds it full is dropped and
counted in ``SC_LOST``, never overwriting another. Replies come at least 45
cycles apart, because a request and the idle word before it take five frames,
and status messages at least 64 frames apart. The frame builder chooses the
records of payload m by cycle 9m + 8. Take the first message that waits, and
let n be the enable from which it is available, so it was queued in cycle
9n - 9 or later. Until the queue first pops, the builder sends at most:

* the rest of the record in flight at enable n, at most 131 bytes;
* the markers of one uplink core reset, 6N bytes;
* code announcements, nine bytes each. Announcements are at least 16 frames
  apart, because a new one is loaded only at an enable with no change
  pending, so at most two are available before the queue's first pop.

In FEC8 at 32 channels these are 131 + 192 + 18 = 341 bytes, so the first pop
comes in payload n + 18, by cycle 9n + 170. Messages queued from cycle 9n - 9
to then are at most five replies and one status message, which six entries
hold. At 24 channels the bytes are 293, the pop comes in payload n + 16 by
cycle 9n + 152, and at most five messages wait. The standard code drains
faster and needs at most four entries at either size. In PRBS and loopback
modes the queue does not drain, so replies may be lost and are counted.

The bound holds for one uplink core reset while messages wait. A core reset
that takes effect while the markers of another are still pending puts a new
set of markers ahead of the queue, so the queue does not pop until the markers
of the last core reset of such a run have been sent. Every message that finds
the queue full meanwhile, a reply or a status message, is dropped and counted
in ``SC_LOST``. The messages held in the queue are kept and sent oldest first
once those markers are out, and later messages are queued and sent as usual.
The reply of the last executed request can be recovered by sending that
request again, because an uplink core reset keeps the agent's stored request
and reply. The request is then a duplicate, counted in ``SC_DUPLICATE`` and
answered with the stored reply, so a repeated core-reset write is not executed
again.

Downlink frame
--------------

A downlink frame is 72 bits, sent as nine bytes per frame at an unknown bit
offset: the 8-bit header ``0xE4`` followed by one RS(8,6) codeword c0 to c7,
each bit 7 first. c0 to c5 carry 48 scrambled data bits. c6 and c7 are parity
of a systematic RS(8,6) code over the same field with generator roots alpha^0
and alpha^1, c0 being the highest-degree symbol.

The data bits are scrambled by the self-synchronizing scrambler x^23 + x^18 + 1,
whose history carries over from frame to frame: each scrambled bit is the data
bit XOR the scrambled bits 18 and 23 positions earlier. The receiver undoes it
with the received bits. In transmission order the descrambled bits are the 24
user bits (``dl_user_o[23]`` first), the 16-bit slow-control word (MSB first)
and the 8-bit fast command (``fc_o`` bit 7 first).

Header choice
~~~~~~~~~~~~~

``0xE4`` (11100100) differs from itself shifted by 1 to 6 bits in at least two
of the overlapping bits, so an 8-bit window that overlaps the header at a shift
of 1 to 6 bits differs from the header in at least two bits whatever the data
bits. At a shift of 7 bits only one bit overlaps and it differs, so such a
window can match the header exactly only if the seven data bits beside it
happen to. No 8-bit header does better at that shift. Every window of a frame
whose 64 codeword bits are zero, other than the header itself, differs from the
header in at least three bits. Static content cannot plant a second header
because the scrambler runs across frames.

Aligner
~~~~~~~

Number the downlink bits k = 0, 1, 2 and so on from bit 7 of the byte in cycle
0. Offset o (0 to 71) is the class of frame starts k with ``k mod 72 = o``. The
header of the frame starting at k is checked in the cycle in which bit k + 7
arrives. The frame's last bit, k + 71, arrives in cycle ``t_last = (k + 71) / 8``
(integer division).

* Every offset keeps a count of consecutive exact header matches, saturating at
  ``lock_count``. A check that matches exactly increments it and any other check
  clears it. Counts keep running while locked.
* While unlocked, the first check that leaves a count at ``lock_count`` locks to
  that offset. Among offsets checked in the same cycle the lowest offset wins.
  The frame of that check is the first locked frame.
* While locked, every frame at the locked offset is delivered to the decoder.
  Its header is accepted if it differs from ``0xE4`` in at most one bit. A frame
  is bad if its header is rejected or its codeword is uncorrectable. A frame
  at the old offset whose header was checked before the lock dropped and whose
  verdict falls after it is not delivered. It gives no fast command, user bits
  or slow-control word, and it is not counted.
* The verdict of a frame is applied in cycle ``t_last + 4``: the lock state in
  that cycle and later includes it, and a check in that cycle may already
  relock. The lock drops when
  the bad frames among the last ``unlock_window`` locked frames reach
  ``unlock_threshold``. The history clears at every lock. The count of the
  offset that was unlocked restarts from zero. A check in a cycle after the
  verdict may lock again at once.

Three identical cores make up the aligner. Every state bit is voted across the
three cores, and the voted state is written back into all three every cycle.
A core whose state differs from the vote in any bit is counted in its
``ALIGN_RESYNC`` counter.

Decoder
~~~~~~~

The decoder corrects any single byte error of the RS(8,6) codeword. A codeword
with syndromes that fit no single-byte error is uncorrectable. A delivered frame
is good if its header was accepted and its codeword was correct or corrected.
Corrected codewords are counted in ``DL_CORRECTED``, also when the frame's
header was rejected. Uncorrectable codewords and
rejected headers are counted in ``DL_UNCORRECTABLE``.

A frame's user bits are valid if the frame is good and the frame delivered 72
bits before it was good too, because the descrambler needs the previous
frame's last 23 data bits. The first frame after a lock therefore has invalid
user bits.

Fast commands and timing
~~~~~~~~~~~~~~~~~~~~~~~~

For every good frame, ``fc_o`` carries its fast command in cycle
``t_last + 10`` and is zero in other cycles. In the same cycle
``dl_user_valid_o`` is high if the user bits are valid, with ``dl_user_o``
holding them. The latency of ten cycles is the same at every bit offset and
across every relock.

.. list-table::
   :header-rows: 1

   * - ``fc_o`` bit
     - Name
     - Action
   * - 0
     - ``l1a``
     - trigger accept
   * - 1
     - ``bc0``
     - bunch counter zero
   * - 2
     - ``ecr``
     - event counter reset
   * - 3
     - ``ocr``
     - orbit counter reset
   * - 4
     - ``calib``
     - calibration pulse
   * - 7:5
     - ``user``
     - user commands

``bcnt_o`` is zero in cycle 0, advances by one every ninth cycle and wraps from
``orbit_length - 1`` to zero. In the cycle in which ``fc_o`` carries BC0,
``bcnt_o`` is zero, and it advances nine cycles later and every ninth cycle
after. It keeps counting while the downlink is unlocked.

``dl_locked_o`` changes in cycle ``t_last + 10`` of a delivered frame and then
shows the lock state after that frame's verdict. It rises with the first locked
frame and falls with the frame whose verdict dropped the lock.

Clock-phase monitor
-------------------

The clock-phase monitor (``kk_clk_mon``) measures two phases against the local
frame: the rising edges of the front ends' 40 MHz clock, which arrives on
``clk_mon_i``, and the bit offset at which the downlink aligner is locked. Each
phase is kept as a wrapped difference from a programmed reference, with its
current value, its range since the last clear, a count of changes and an alarm
window. The edges also feed a nine-bin histogram over a window of frames, from
which software finds the edge position to a fraction of a cycle, and a fault
check on the spacing of successive edges. The monitor has no effect on the
uplink, the downlink or any output other than the status message flag given
below.

Input synchronizer
~~~~~~~~~~~~~~~~~~

``clk_mon_i`` is frequency-locked to ``clk_i`` at one ninth of its rate, with
an unknown phase, and it is high and low for at least two cycles of ``clk_i``
each. Its peak-to-peak jitter plus the setup and hold window of the first flops
must stay below one cycle (2.778 ns). The two-adjacent-cycle rule below and the
spacings of a good clock under Edge faults hold only within that bound. A pulse
of ``clk_mon_i`` shorter than one cycle is outside this specification. It may be
seen as one sample or not at all, so faults are tested with glitches that last
whole cycles.

``clk_mon_i`` passes the synchronizer wrapper ``kk_sync_tmr``: three separate
two-flop synchronizers on ``clk_i``, each reset to 1 by its own copy of the
synchronized reset, followed by a majority vote. The vote is taken into one
voted register of the monitor, the vote register, which feeds every other use.
``kk_sync_tmr`` is the only synchronizer of the block besides the reset
synchronizers.

Let x(t) be the value of ``clk_mon_i`` captured by the first flops at the
rising edge of ``clk_i`` that ends cycle t, or the majority of the three
captures where they differ (see below). The vote register reads x(t) in cycle
t + 3 for t >= 0, and 1 in cycles 0 to 2. An edge is a sample t >= 1 with
x(t - 1) = 0 and x(t) = 1. It is found by the monitor in cycle t + 3, and the
monitor records it at sample cycle t, which removes the fixed delay of three
cycles. Its edge cycle is ``p = t mod 9`` (0 to 8), the cycle of the frame in
which ``clk_mon_i`` rose: frame enable n is in cycle 9n, so p = 0 is the cycle
of a frame enable. A rising edge of ``clk_mon_i`` that lies between the
``clk_i`` edges that start and end cycle t, clear of the first flops' setup and
hold window, thus has sample t. Because the synchronizers and the vote register
reset to 1, a ``clk_mon_i`` that is already high when reset ends gives no edge.

A rising edge of ``clk_mon_i`` inside the setup and hold window of the edge
that ends cycle t may be captured as 0 or 1 by each first flop on its own. A
copy that captures 0 captures 1 one cycle later, because the input stays high
for at least two cycles, so each copy rises once, at sample t or t + 1, and
stays high. The majority of three such copies also rises exactly once, at t or
t + 1, and never returns to 0 in between, so the edge is found in one of two
adjacent cycles and is never lost or doubled. A falling edge is captured in the
same way, so it never makes a rising edge of the vote. The same holds if any
one copy takes an arbitrary value from an upset, because the other two copies
then decide the vote.

A copy whose flops have not resolved within their cycles leaves the vote
unresolved when the other two copies captured different values, which happens
around every edge. That vote feeds only the vote register. Its three flops may
resolve to different values, but they are voted again before any use, so the
edge detector, the histogram and the spacing logic all see the same sample,
which is one of the two adjacent values above. A wrong or inconsistent sample
therefore needs two copies of the vote register to fail to resolve within the
same cycle. The rate of this is negligible at 360 MHz. Copies of the vote
register that resolved apart are counted as one disagreement of unit 13. The
copies of ``kk_sync_tmr`` differ for a cycle around edges in normal operation,
so their disagreement is not counted.

``clk_mon_i`` has the minimum and maximum input delays of every input port. In
addition, the path from the port to the three first flops has a maximum delay
of 500 ps beyond the input delay. An unbounded route would add an offset that
depends on the corner to every measured edge cycle, which is the value from
which software sets the broadcast launch cycle. Every path after the first
flops is timed as usual.

Configuration and frames
~~~~~~~~~~~~~~~~~~~~~~~~

``CLKMON_CONTROL``, ``CLKMON_EDGE_REF``, ``CLKMON_EDGE_LIMIT``,
``CLKMON_OFFSET_REF`` and ``CLKMON_OFFSET_LIMIT`` are shadow registers. Their
active copies load at the first frame enable e after the write access
(9e > w for an access in cycle w), as every shadow register does, and hold the
new values from cycle 9e + 1. The settings of frame n are the active copies as
they stand in cycle 9n, before the load of enable n. They apply to the edges of
frame n (samples 9n to 9n + 8) and to the offset record of enable n. A load at
enable e therefore applies from frame e + 1. An edge is judged with the
settings of the frame of its sample, even though it is found three cycles
later.

The edge monitor runs in the frames whose settings have bit 0 of
``CLKMON_CONTROL`` (edge enable) set. Edges of other frames are ignored
entirely. The offset monitor runs at the frame enables whose settings have bit
1 (offset enable) set. Both are clear after ``rst_ni``.

``CLKMON_COMMAND`` is a write-one register. Bit 0 releases the held histogram
and bit 1 clears the monitor's alarms, each in the cycle of the write access.
It reads zero.

Edge histogram
~~~~~~~~~~~~~~

The window exponent W (bits 7:4 of ``CLKMON_CONTROL``, 0 to 15) sets a window
of 2^W frames, from one frame (25 ns) for tests to 32,768 frames (819.2 us).
A window starting at frame e covers the edges of samples 9e to
9(e + 2^W) - 1. Bin p of the window counts its edges with edge cycle p, every
edge of a frame in which the edge monitor runs. A sample cycle holds at most
one edge and edge cycle p occurs once per frame, so a bin never exceeds 2^W and
its 16 bits never saturate.

A window starts with a frame e whose settings have the edge enable set, in
these cases:

* the settings of frame e - 1 have the edge enable clear (as before the first
  enable after ``rst_ni``);
* the W of frame e differs from that of frame e - 1;
* the previous window ended with frame e - 1.

In the first two cases a window in progress is abandoned: its bins are
discarded, it gets no window number and it is not counted. Settings that first
apply to the frame after a window's last frame do not abandon it, because all
its frames were judged under the old settings. Clearing the edge enable
abandons the window in progress with the first frame whose settings have the
enable clear.

A window starting with frame e finishes in cycle f = 9(e + 2^W) + 2, when its
last possible edge is found. Finished windows are numbered from 0 after
``rst_ni`` in the order in which they finish, wrapping from 65535 to 0. At the
edge that ends cycle f the finished window, with any edge found in cycle f, is
copied into the held copy if the held copy is empty in cycle f or a release
access is in cycle f. Otherwise the finished window is discarded and counted
in ``CLKMON_WINDOWS_LOST``, and its number is used up. The held copy
(``CLKMON_BIN0`` to ``CLKMON_BIN8``, the window number in
``CLKMON_HELD_WINDOW`` and its W in ``CLKMON_STATUS`` bits 15:12) shows a newly
held window from cycle f + 1, with ``CLKMON_STATUS`` bit 3 (held) set.

The held copy never changes while it is held. Software reads a consistent
histogram by waiting for bit 3, reading the nine bins and the window number
in any order and over as many frames as it needs, and then writing
``CLKMON_COMMAND`` with bit 0 (release) set. A release whose access is in
cycle w empties the held copy from cycle w + 1: bit 3 reads 0, and the bins,
the window number and ``CLKMON_STATUS`` bits 15:12 keep their values until the
next window is held. The next window to finish after that is held. A release
while the held copy is empty has no effect. Windows that finish while software
reads are discarded and counted. A request takes at least five frames, so ten
reads back to back span at least 50 frames, and windows shorter than that are
expected to be lost in part.

Edge faults
~~~~~~~~~~~

Successive edges of a good clock are 9 samples apart, or 8 or 10 where the edge
dithers across a cycle boundary, including from edge cycle 8 of one frame to
edge cycle 0 of the next. Faults are judged on that spacing, never on the
count of edges in a frame.

The monitor keeps the sample r of the last reference event, which is an edge or
a missing-edge event, and whether that event was an edge. When the edge monitor
starts (frame e runs it and frame e - 1 does not), r is set to 9e - 1 as a
missing-edge event without counting it. Then, for every sample t at which the
edge monitor runs:

* An edge at t after an edge at r has spacing d = t - r. A spacing of 8, 9 or
  10 is good. A spacing of 2 to 4 is a doubled edge and counts in
  ``CLKMON_DOUBLED``. A spacing of 5 to 7 is an early edge and counts in
  ``CLKMON_EARLY``. The edge becomes the reference event.
* An edge at t after a missing-edge event is not judged and becomes the
  reference event.
* A sample t = r + 10 that is not an edge is a missing edge, because every
  edge in between would have become the reference event. It counts in
  ``CLKMON_MISSING`` and becomes the reference event.

A spacing of 1 cannot occur, because an edge needs a 0 sample before it, and a
spacing of 11 or more is always preceded by a missing-edge event. A stopped
clock counts one missing edge every 10 cycles. A lost edge, or a phase jump
later by two cycles or more, counts one missing edge, and the edge after it is
not judged. A phase jump earlier by two to four cycles counts one early edge,
and one earlier by five to seven cycles counts one doubled edge. An extra edge
at a spacing of 2 to 7 after a good edge, with the next edge 9 samples after
that good edge, counts one doubled and one early edge. Each fault event also
sets the fault alarm. An event of sample t is counted at the edge that ends
cycle t + 3 and is read from cycle t + 4.

Edge phase
~~~~~~~~~~

Only an edge at a good spacing (8 to 10) from the edge before it records a
phase. Doubled and early edges, the first edge after the edge monitor starts
and the first edge after a missing edge record none, although every edge goes
into the histogram. A glitch therefore changes no phase record, and after a real
phase jump the next edge at a good spacing records the new phase.

The edge reference R_e (``CLKMON_EDGE_REF``, 0 to 8) is the expected edge
cycle. A recorded edge has the difference ``D_e = ((p - R_e + 4) mod 9) - 4``,
from -4 to 4. An edge dithering between cycle 8 of one frame and cycle 0 of
the next, with R_e = 8, has differences 0 and 1. For a recorded edge of sample
t, at the ``clk_i`` edge that ends cycle t + 3:

* ``CLKMON_EDGE_PHASE`` takes D_e and p as the current value;
* the edge range (``CLKMON_EDGE_RANGE``) takes D_e as both minimum and maximum
  if it is empty, and otherwise widens to include it;
* the change rule below is applied;
* if the magnitude of D_e exceeds the limit L_e (``CLKMON_EDGE_LIMIT``, 0 to
  4), the edge alarm is set. L_e = 4, the reset value, never sets it.

The change rule works on the edge cycle itself, so it does not depend on the
reference. The monitor keeps a settled cycle S with a valid bit
(``CLKMON_STATUS`` bit 4). The first recorded edge after the edge monitor
starts sets S and counts no change. A later recorded edge whose cycle p is at
a circular distance of two or more from S, that is
``min((p - S) mod 9, (S - p) mod 9) >= 2``, counts one change in
``CLKMON_EDGE_CHANGES`` and sets S to p. An edge at S or next to it changes
nothing, so an edge that dithers between two adjacent cycles counts no change,
however often it dithers. A drift counts one change for every two cycles of
movement. A move of one cycle shows in the current value, the range and the
histogram, but not in the change count. ``CLKMON_EDGE_PHASE`` bits 11:8 show
S.

When the edge monitor starts with frame e, S and its valid bit clear at the
edge that ends cycle 9e + 2, so ``CLKMON_EDGE_PHASE`` bits 11:8 and
``CLKMON_STATUS`` bit 4 read 0 from cycle 9e + 3. The current value in
``CLKMON_EDGE_PHASE`` bits 7:0 is kept until the next recorded edge.

Downlink offset
~~~~~~~~~~~~~~~

At every frame enable n at which the offset monitor runs, the monitor takes
the voted lock state and locked offset o of the aligner in cycle 9n, which are
the values that ``DL_STATUS`` returns to a read whose access is in cycle 9n.
The aligner's voted state changes at the edge that ends the cycle of the step
that changes it. A lock found by the header check in cycle t_c reads as locked
at its offset from cycle t_c + 1. A verdict that drops the lock, applied in
cycle ``t_last + 4`` of its frame, reads as unlocked from cycle
``t_last + 5``. The record of enable n thus sees a lock if t_c < 9n and an
unlock if t_last + 4 < 9n.

With the offset reference R_o (``CLKMON_OFFSET_REF``, 0 to 71) the difference
is ``D_o = ((o - R_o + 36) mod 72) - 36``, from -36 to 35. A slip from offset
71 to offset 0 moves D_o by one step.

If the aligner is locked in cycle 9n, at the edge that ends cycle 9n:

* ``CLKMON_OFFSET`` takes D_o and o;
* the offset range (``CLKMON_OFFSET_RANGE``) takes D_o or widens to include it;
* if a last locked offset exists and differs from o, one change counts in
  ``CLKMON_OFFSET_CHANGES``, and o then becomes the last locked offset;
* if the magnitude of D_o exceeds the limit L_o (``CLKMON_OFFSET_LIMIT``, 0
  to 36), the offset alarm is set. L_o = 36, the reset value, never sets it.

If the aligner is unlocked in cycle 9n, nothing is recorded and every value
stays as it was, so the frames of an unlock and of the hunt that follows set
no alarm and count no change. The first locked record after a relock compares
its offset with the last locked offset before the unlock: a relock at another
offset counts exactly one change, and a relock at the same offset counts none.
The last locked offset is kept while the offset monitor is disabled, and it is
cleared only by ``rst_ni``, so the first locked record after reset counts no
change. The offset changes only at a lock, so no hysteresis is applied.

Ranges and alarms
~~~~~~~~~~~~~~~~~

Each range holds a minimum, a maximum and a valid bit (``CLKMON_STATUS`` bits
5 and 6), and reads zero while empty. Any write to ``CLKMON_EDGE_RANGE`` or
``CLKMON_OFFSET_RANGE`` empties that range at the edge that ends the cycle of
the access. A value recorded in the same cycle is lost, as a counter event is.
A range keeps values computed with the reference that was active when each
was recorded, so software empties it after it changes a reference.

The edge alarm, the offset alarm and the fault alarm (``CLKMON_STATUS`` bits 0
to 2) are sticky. Each is set at the edge that ends the cycle of its event
(t + 3 for an edge or a missing edge of sample t, 9n for an offset record) and
reads high from the next cycle. A write of ``CLKMON_COMMAND`` with bit 1 set,
whose access is in cycle w, clears all three at the edge that ends cycle w, and
an event in cycle w sets its alarm again at the same edge. Nothing else clears
them: the alarm clear of ``CONTROL`` (bit 2), the counter clears and the range
clears leave them as they are. The clock alarm is the OR of the three. It is
flag bit 5 of every status message, taken in the cycle of the message's enable
n like the other flags. The monitor drives no port.

Counters
~~~~~~~~

The six counters are 16 bits, saturate at ``0xFFFF`` and clear on any write to
them, like every counter of the block. An event of cycle c is read from cycle
c + 1, and a clear and an event in one cycle leave zero.

.. list-table::
   :header-rows: 1

   * - Counter
     - Counts
   * - ``CLKMON_MISSING``
     - missing-edge events
   * - ``CLKMON_DOUBLED``
     - edges at a spacing of 2 to 4 from the previous edge
   * - ``CLKMON_EARLY``
     - edges at a spacing of 5 to 7 from the previous edge
   * - ``CLKMON_EDGE_CHANGES``
     - changes of the settled edge cycle
   * - ``CLKMON_OFFSET_CHANGES``
     - locked records at an offset other than the last locked one
   * - ``CLKMON_WINDOWS_LOST``
     - finished windows discarded because the held copy was full

Resets of the monitor
~~~~~~~~~~~~~~~~~~~~~

``rst_ni`` sets every register of the monitor to its reset value in the table,
empties the held copy and both ranges, clears the settled cycle, the last
locked offset and the window number, and abandons the window in progress. A
read whose access is in cycle 0 or later, before any edge or offset record,
returns those reset values. The synchronizer copies and the vote register
restart at 1, so the first edge found is a rise of ``clk_mon_i`` seen after
cycle 0.

A soft reset changes nothing in the monitor. The uplink core reset, the channel
resets and the priority reset do not reach it, and every read after one of them
returns what it would return without the reset. Clearing the edge enable is the
monitor's own restart.

Upsets in the monitor
~~~~~~~~~~~~~~~~~~~~~

The monitor's state, vote register, bins, held copy and counters are voted
cells of unit 13 (``SEU_CLKMON``). An upset of one copy is masked and counted
like any other. The synchronizer copies of ``kk_sync_tmr`` are voted but not
counted, as given under Input synchronizer.

Configuration broadcast
-----------------------

The configuration broadcast (``kk_fe_bcast``) sends a message of 1 to 32 bytes
from the register file to a chosen set of front ends, one bit per frame, on a
line of each front end's own (``fe_cfg_o[c]``). Software fills the buffer, the
channel mask and the control word, sets the launch cycle from the clock-phase
monitor's measurement and starts the message, at once or at a bunch count. The
unit refuses every change to these registers while it is busy, so it reads them
directly and a message always goes out as it was started. Its state and its
line registers are voted cells.

Lines and framing
~~~~~~~~~~~~~~~~~

Each line leaves a voted register of its own. A line is high while idle, and
the line of a channel whose mask bit is clear stays high. A message goes out on
every masked line at once, with the same bits in the same cycles.

A bit lasts one frame. The lines change only at the ``clk_i`` edge that starts a
cycle 9n + L, where L is the launch cycle, and hold every bit for nine cycles.
The assertion of ``rst_ni``, which sets every line high at once, is the only
exception. A byte is ten bits: a start bit 0, the eight data bits with bit 7
first, and a stop bit 1. The bytes of a message follow each other without a
gap, so a receiver that finds the line high where a start bit is due has reached
the end of the message, or of a message cut short (see Resets of the
broadcast).

Message
~~~~~~~

With the length n of ``BCAST_CONTROL`` (1 to 32), a message is M = n + 2 bytes.

.. list-table::
   :header-rows: 1

   * - Byte
     - Content
   * - 0
     - length n
   * - 1 to n
     - buffer bytes 0 to n - 1
   * - n + 1
     - CRC-8 over bytes 0 to n

Buffer byte 2k is bits 15:8 of ``BCAST_DATA`` k and byte 2k + 1 is bits 7:0.
The CRC-8 is the one of the record header: polynomial ``0x07``, initial value
``0xFF``, no reflection and no final inversion. The one-byte message ``0xA5``
thus goes out as the bytes ``01 A5 B0``, and the two bytes ``12 34`` as
``02 12 34 0C``.

A message takes 10M frames, or 90M cycles. The longest, with 32 bytes, is 34
bytes of 10 bits, 340 frames (8.5 us).

Launch cycle
~~~~~~~~~~~~

A front end samples its line at the rising edge of its 40 MHz clock, which is
the clock that reaches the block on ``clk_mon_i``. ``BCAST_LAUNCH`` holds the
launch cycle L (0 to 8). With the edge cycle p measured by the clock-phase
monitor (see Edge histogram and Edge phase), software sets L = (p + 5) mod 9.

An edge of edge cycle p lies between the ``clk_i`` edges that start and end
cycle p of the frame. The lines change at the starts of cycles p - 4 and p + 5
(modulo 9), so the sampling edge comes four to five cycles after one change and
four to five cycles before the next, about half a frame from both.

An edge that dithers across a cycle boundary fills two adjacent bins of the
histogram, p and (p + 1) mod 9. Software then takes the earlier bin as p (bin 8
for a split between bins 8 and 0), whatever share each bin holds. The edge lies
close to the start of cycle p + 1, so it comes five cycles after one change of
the lines and four before the next. A histogram with edges in two bins that are
not adjacent shows a clock fault (see Edge faults), and no launch cycle fits
it.

These margins are reduced by the jitter of the clock, by the output delay of
``fe_cfg_o`` and by the skew between the clock at the front end and on
``clk_mon_i``, which together must stay below four cycles (11.1 ns). A front end
that samples at another point of its clock adds that offset to p.

Starting
~~~~~~~~

A write of ``BCAST_START`` with bit 0 set, whose register access is in cycle w
and finds the unit not busy, starts a message. The unit is busy from cycle
w + 1 and sends the message as the registers stand after the access of cycle
w. Bit 12 of ``BCAST_CONTROL`` chooses the start mode, and ``BCAST_BUNCH``
holds the bunch count B of mode 1.

The start bit of the length byte goes out in cycle s, which is:

* in mode 0, the first cycle at or after the earliest cycle a with
  s mod 9 = L;
* in mode 1, the first such cycle for which the bunch count predicted for
  cycle s + 4 equals B.

The earliest cycle a is the later of w + 3 and q + 90, where q is the idle
point given under Repeats and idle time. Bit i of the message (bit 0 being that
start bit) is on the masked lines in cycles s + 9i to s + 9i + 8.

A front end whose edge cycle p gave L = (p + 5) mod 9 samples bit i in cycle
s + 9i + 4 (see Launch cycle). The bunch count predicted for cycle s + 4 is
the value of ``bcnt_o`` in cycle s - 2, advanced by the steps that the counter
makes in cycles s - 1 to s + 4 when it counts on without a BC0. ``bcnt_o``
advances every ninth cycle at a phase set by the downlink (see Fast commands and
timing), so in a running system the first bit is sampled while ``bcnt_o`` shows
B, whatever the bit offset of the downlink, the launch cycle and the front
end's phase, and every module of a system started for B receives it in the same
bunch crossing. The two cycles before s give the unit time to compare the count
and register the start bit.

If the cycle so found comes before a, as for a count that has just passed, the
start waits for the next orbit, ``orbit_length`` frames later (89.1 us at
3564), and the unit is busy while it waits. A BC0 that agrees with the counter
changes nothing. One that moves it, as the first BC0 after ``rst_ni`` or a BC0
after a relock at another offset, is seen by the rule from the cycle after it
moves ``bcnt_o``. It can shorten or lengthen one value of ``bcnt_o``, and the
first cycle that meets the rule is taken. A move in cycles s - 1 to s + 4 is not
seen, so the first bit is then sampled at the count as it stands after the
move. If BC0 commands come at most B frames apart, the count B may never be
predicted, and the start waits until it is aborted. A bunch count of
``orbit_length`` or more cannot be stored (see Busy and refused writes).

``BCAST_STATUS`` bit 1 (waiting) reads 1 in cycles w + 1 to s - 1.

Repeats and idle time
~~~~~~~~~~~~~~~~~~~~~

``BCAST_CONTROL`` bits 11:8 hold the repeat count R (0 to 15). A start sends the
message R + 1 times, each send identical. Send k (k = 0 to R) starts in cycle
s_k = s + 90k(M + 1), so every send is followed by ten frames of idle line, one
byte time, before the next. Only send 0 waits for the bunch count.

Send k ends with cycle e_k = s_k + 90M - 1, the last cycle of its last stop
bit. ``BCAST_SENT`` counts each send in cycle e_k, read from cycle e_k + 1, so
a start that completes adds R + 1. The unit is busy up to cycle e_R and not
busy from cycle e_R + 1 = s + 90(M(R + 1) + R).

The idle point q is the cycle after the last stop bit of the last send
(e_R + 1), the cycle h in which the lines return high after an abort or an
uplink core reset that abandoned a message (see Resets of the broadcast), or
cycle 0 after ``rst_ni``. Because a is at least q + 90, every message, like
every repeat, has ten frames of idle line before its first start bit. Within a
message a line is high for at most nine bits in a row (a data byte ``0xFF`` and
its stop bit), so a run of ten or more high bits is idle and the next low bit
is the start bit of a length byte. A receiver that lost framing finds the next
message in this way.

Busy and refused writes
~~~~~~~~~~~~~~~~~~~~~~~

A write whose register access is in a cycle in which the unit is busy, to
``BCAST_CONTROL``, ``BCAST_BUNCH``, ``BCAST_LAUNCH``, ``BCAST_MASK_LOW``,
``BCAST_MASK_HIGH``, ``BCAST_START`` or ``BCAST_DATA0`` to ``15``, is refused
whatever its data. It has no effect, is answered with status ``0x02`` and is
counted in ``BCAST_REFUSED`` in the cycle of the access. The unit is busy in
cycle c exactly when ``BCAST_STATUS`` bit 0 reads 1 for an access in cycle c.
Reads are never refused. Writes to ``BCAST_SENT`` and ``BCAST_REFUSED`` clear
them, busy or not.

A write to ``BCAST_BUNCH`` while the unit is not busy whose bits 11:0 are
``orbit_length`` or more is refused in the same way and answered with status
``0x03``. While the unit is busy it gets ``0x02`` whatever its value.

``BCAST_START`` bit 1 aborts the unit and is never refused. A write with bit 1
set, whose access is in a cycle in which the unit is busy, is answered with
status ``0x00``, counted in neither counter, and ends the unit's work as given
under Resets of the broadcast, whatever bit 0 holds. While the unit is not busy
bit 1 has no effect, and bit 0 starts a message as usual. A write of
``BCAST_START`` with bit 1 clear while the unit is busy is refused with
``0x02`` like the other writes.

A start request that is a duplicate of the last request is answered with the
stored reply and not executed (see Agent behaviour), so a retried start never
sends a message twice, and a retried refused write gets ``0x02`` or ``0x03``
again even if it would now be accepted.

Resets of the broadcast
~~~~~~~~~~~~~~~~~~~~~~~

``rst_ni`` sets every line high as it is asserted, and the lines stay high
until a message is sent. It sets the broadcast's registers and counters to
their reset values and leaves the unit idle, with q = 0.

An uplink core reset, written or from the watchdog, ends the unit's work at its
frame enable T. An abort (``BCAST_START`` bit 1) whose register access is in
cycle w while the unit is busy does the same at T = w + 1. A send whose last
cycle e_k is T or earlier is complete and counted as usual. What remains after
cycle T is abandoned and not counted: the rest of a send, a start waiting for
its cycle or its bunch count, and the repeats still to come. If anything was
abandoned, the bit on the lines in cycle T is held to its end, and the lines
are high from cycle h, the first cycle after T with h mod 9 = L, so they still
change only at launch cycles. Each cycle's L is the value stored in the cycle
before, so a write of ``BCAST_LAUNCH`` in cycles T + 1 to h - 1, which only the
watchdog's core reset leaves room for, moves h to the new launch cycle. Busy and waiting then read 0 from cycle T + 1,
``BCAST_STATUS`` bit 2 (aborted) reads 1 from cycle T + 1, and the idle point q
becomes h. A core reset that finds nothing to abandon leaves the unit as it is.
The core reset and the abort keep the buffer, mask, control word, bunch count,
launch cycle and both counters. An accepted start clears bit 2 from cycle
w + 1.

The channel resets and the priority reset do not reach the unit, and a message
goes on unchanged on the line of a channel under reset.

Upsets in the broadcast
~~~~~~~~~~~~~~~~~~~~~~~

The unit's state and its N line registers are voted cells of unit 14
(``SEU_BCAST``). An upset of one copy is masked and counted like any other, and
never changes a bit on a line or the cycle of a change. The broadcast's
registers, the buffer included, and its two counters are cells of the register
file (unit 10).

Slow control
------------

Request words
~~~~~~~~~~~~~

Slow control uses the 16-bit slow-control word of consecutive good frames. The
idle word is ``0x0000``. A request is four words.

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - start
     - bits 15:12 ``0xA``, bits 11:8 command, bits 7:0 sequence number
   * - address
     - register address
   * - data
     - write data (any value for a read)
   * - check
     - bits 15:8 zero, bits 7:0 CRC-8 over the six bytes of start, address and
       data, high bytes first

Commands are ``0x1`` write and ``0x2`` read.

Agent behaviour
~~~~~~~~~~~~~~~

* After any reset the agent waits for an idle word. A start word is accepted
  only in the word directly after an idle word.
* Any other non-idle word where a start word could be accepted, and a start word
  with an unknown command, abort (counted in ``SC_ABORT``).
* A bad frame, which always accompanies a loss of lock, aborts a request in
  progress (counted in ``SC_ABORT``) and otherwise breaks the idle-start
  sequence.
* A check word with non-zero high byte or a wrong CRC is counted in ``SC_CRC``.
* After an abort, a CRC error or a completed request, the agent waits for an
  idle word again. Non-idle words while waiting are ignored and not counted.

A random good-looking word after an idle word passes as a request with
probability 2^-23 (tag 1/16, command 2/16, zero high byte and matching CRC
1/65536).

A valid request that equals the last executed request in sequence number,
command, address and data is a duplicate. It is not executed, it is counted in
``SC_DUPLICATE``, and the stored reply is queued again, identical. Any other
valid request is executed on the register bus, stored with its reply, and its
reply is queued. Every reset of the agent clears the stored request, so the
first request after a reset always executes.

The back end must give every new request a sequence number different from
that of the request before it. A request equal to the last one in every field
is taken for a retry and answered with the stored reply, so a new read of a
changing register under a reused number would return the old value. The
protocol model (``make model``) finds that case when the back end reuses
numbers and finds none when it does not. A request whose reply was lost before
a reset is executed again if it is retried after the reset, because the reset
clears the stored request.

The register access and the queueing of the reply happen in cycle
``t_last + 16`` of the frame carrying the check word. A read returns the
register's value in that cycle.

Registers
---------

All registers are 16 bits at 16-bit addresses. Reserved bits read as zero and
ignore writes. Counters are 16 bits, saturate at ``0xFFFF`` and clear on any
write. Configuration registers (marked shadow) are written into a shadow copy
and read back from it; the logic uses the active copy, which loads from the
shadow at the first frame enable after the write, except the per-channel burst
size and transfer count, which load as given under Channel state. The
per-channel active copies are readable. Write-one bits act once and read as
zero. A write to a read-only register has no effect and is answered with status
``0x00``. The burst and count fields are bits 7:0 and the clamps apply to that
field, so ``0x00FF`` written to ``BURST_SHADOW`` stores 128 and ``0x0100``
stores 1.

``UP_CODE`` bit 0 is not shadowed. The logic compares it with the code in
force at frame enables and schedules a change as given under Code changes.
Bits 8 to 10 and ``UP_SWITCH`` show the state after the steps of the last
frame enable before the read, so a read whose register access is in the cycle
of enable n shows the state after enable n - 1. Bit 10 is zero while no change
is pending.

``SCHED_STATUS`` bits 5:0 and 14, ``CH_STATUS`` bits 2:0, ``BURST_ACTIVE``,
``COUNT_ACTIVE``, ``READ_POINTER``, ``COMMIT_POINTER`` and ``OVERFLOWS`` show
the state after the steps of frame enable n to a read whose register access is
in cycles 9n + 5 to 9n + 9. A read whose register access is in cycles 9n + 1
to 9n + 4 may show the state before or after enable n.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x0000``
     - ``ID``
     - RO
     - ``0x4B46``
     -
   * - ``0x0001``
     - ``VERSION``
     - RO
     - ``0x0105``
     - 15:8 major, 7:0 minor (release 1.5)
   * - ``0x0002``
     - ``BUILD``
     - RO
     - build
     - 5:0 channels, 11:8 log2 of region bytes
   * - ``0x0004``
     - ``CONTROL``
     - W1
     - 0
     - 0 uplink core reset, 1 priority reset, 2 alarm clear
   * - ``0x0005``
     - ``UP_MODE``
     - shadow
     - 0
     - 1:0 payload mode (0 records, 1 PRBS, 2 loopback, 3 records)
   * - ``0x0006``
     - ``STATUS_INTERVAL``
     - shadow
     - 1024
     - status interval in frames; a write below 64 stores 64
   * - ``0x0007``
     - ``DL_CONTROL``
     - RW
     - 0
     - 0 downlink PRBS check enable
   * - ``0x0008``
     - ``SCHED_STATUS``
     - RO
     - 0
     - 4:0 active channel, 5 active valid, 12:8 saved channel, 13 saved valid,
       14 priority reset pending; while bit 5 is clear, bits 4:0 hold the
       channel that started the last transfer, 0 after ``rst_ni`` and an uplink
       core reset
   * - ``0x0009``
     - ``DL_STATUS``
     - RO
     - 0
     - 0 locked, 7:1 locked offset, any value while bit 0 is clear
   * - ``0x000A``
     - ``SEU_STATUS``
     - RO
     - 0
     - 0 alarm
   * - ``0x000B``
     - ``UP_CODE``
     - RW, RO
     - 0
     - 0 requested code (RW, 0 standard, 1 FEC8), 8 code in force, 9 change
       pending, 10 pending code
   * - ``0x000C``
     - ``UP_SWITCH``
     - RO
     - 0
     - switch frame F of the pending change, zero while none is pending
   * - ``0x000D``
     - ``SUPPRESS_KEEP``
     - RW
     - 0
     - 1:0 keep count KEEP of zero suppression
   * - ``0x0010`` + i
     - counters
     - counter
     - 0
     - see below
   * - ``0x0020`` + u
     - ``SEU_*``
     - counter
     - 0
     - disagreement cycles of unit u
   * - ``0x0030``
     - ``CHECK_CONTROL``
     - shadow, W1
     - 0
     - 0 check enable, 1 source (0 internal, 1 loopback), 2 inject every
       frame, 3 PRBS check, 8 inject once (W1)
   * - ``0x0031``
     - ``CHECK_PATTERN_HI``
     - shadow
     - 0
     - injection pattern bits 31:16
   * - ``0x0032``
     - ``CHECK_PATTERN_LO``
     - shadow
     - 0
     - injection pattern bits 15:0
   * - ``0x0033``
     - ``CHECK_MASK``
     - shadow
     - 0
     - 8:0 words of the frame that are injected
   * - ``0x0034``
     - ``CHECK_STATUS``
     - RO
     - 0
     - 0 locked, 1 code of the last counted frame, 2 active, 7:4 phase
   * - ``0x0038`` + j
     - check counters
     - counter
     - 0
     - see below and under Uplink check unit
   * - ``0x0040``
     - ``CLKMON_CONTROL``
     - shadow
     - 0
     - 0 edge enable, 1 offset enable, 7:4 window exponent W
   * - ``0x0041``
     - ``CLKMON_EDGE_REF``
     - shadow
     - 0
     - 3:0 edge reference R_e; above 8 stores 8
   * - ``0x0042``
     - ``CLKMON_EDGE_LIMIT``
     - shadow
     - 4
     - 2:0 edge limit L_e; above 4 stores 4
   * - ``0x0043``
     - ``CLKMON_OFFSET_REF``
     - shadow
     - 0
     - 6:0 offset reference R_o; above 71 stores 71
   * - ``0x0044``
     - ``CLKMON_OFFSET_LIMIT``
     - shadow
     - 36
     - 5:0 offset limit L_o; above 36 stores 36
   * - ``0x0045``
     - ``CLKMON_STATUS``
     - RO
     - 0
     - 0 edge alarm, 1 offset alarm, 2 fault alarm, 3 held, 4 settled cycle
       valid, 5 edge range valid, 6 offset range valid, 7 last locked offset
       valid, 15:12 W of the held window
   * - ``0x0046``
     - ``CLKMON_EDGE_PHASE``
     - RO
     - 0
     - 3:0 current D_e, 7:4 edge cycle p of the last edge, 11:8 settled cycle
       S
   * - ``0x0047``
     - ``CLKMON_EDGE_RANGE``
     - RO, clear
     - 0
     - 3:0 minimum D_e, 11:8 maximum D_e
   * - ``0x0048``
     - ``CLKMON_OFFSET``
     - RO
     - 0
     - 6:0 current D_o, 14:8 last locked offset o
   * - ``0x0049``
     - ``CLKMON_OFFSET_RANGE``
     - RO, clear
     - 0
     - 6:0 minimum D_o, 14:8 maximum D_o
   * - ``0x004A``
     - ``CLKMON_HELD_WINDOW``
     - RO
     - 0
     - number of the held window
   * - ``0x004B``
     - ``CLKMON_COMMAND``
     - W1
     - 0
     - 0 release the held histogram, 1 alarm clear
   * - ``0x0050`` + p
     - ``CLKMON_BIN0`` to ``8``
     - RO
     - 0
     - edges of the held window in edge cycle p (p = 0 to 8)
   * - ``0x0060`` + k
     - clock-phase counters
     - counter
     - 0
     - see below and under Clock-phase monitor
   * - ``0x0070``
     - ``BCAST_CONTROL``
     - RW
     - ``0x0001``
     - 5:0 length n, 0 stores 1 and above 32 stores 32; 11:8 repeat count R;
       12 start mode (0 at once, 1 at the bunch count)
   * - ``0x0071``
     - ``BCAST_BUNCH``
     - RW
     - 0
     - 11:0 bunch count B
   * - ``0x0072``
     - ``BCAST_LAUNCH``
     - RW
     - 0
     - 3:0 launch cycle L; above 8 stores 8
   * - ``0x0073``
     - ``BCAST_MASK_LOW``
     - RW
     - 0
     - bit c sends on line c, channels 15 to 0
   * - ``0x0074``
     - ``BCAST_MASK_HIGH``
     - RW
     - 0
     - bit c - 16 sends on line c, channels 31 to 16
   * - ``0x0075``
     - ``BCAST_START``
     - W1
     - 0
     - 0 start, 1 abort
   * - ``0x0076``
     - ``BCAST_STATUS``
     - RO
     - 0
     - 0 busy, 1 waiting for the first bit, 2 last message aborted
   * - ``0x0077``
     - ``BCAST_SENT``
     - counter
     - 0
     - sends completed
   * - ``0x0078``
     - ``BCAST_REFUSED``
     - counter
     - 0
     - writes refused with status ``0x02`` or ``0x03``
   * - ``0x0080`` + k
     - ``BCAST_DATA0`` to ``15``
     - RW
     - 0
     - 15:8 buffer byte 2k, 7:0 buffer byte 2k + 1 (k = 0 to 15)

.. list-table::
   :header-rows: 1

   * - Offset i
     - Counter
     - Counts
   * - 0
     - ``DL_CORRECTED``
     - downlink codewords corrected, counted in cycle t_last + 6 of the frame
   * - 1
     - ``DL_UNCORRECTABLE``
     - delivered downlink frames that were bad, counted in cycle t_last + 6
   * - 2
     - ``SC_CRC``
     - slow-control check word failures, counted in cycle t_last + 7 of the
       frame that causes the event
   * - 3
     - ``SC_ABORT``
     - slow-control aborts, counted in cycle t_last + 7 of the frame that
       causes the event
   * - 4
     - ``SC_DUPLICATE``
     - duplicate requests answered by replay, counted in cycle t_last + 17 of
       the frame carrying the check word
   * - 5
     - ``SC_LOST``
     - priority messages dropped on a full queue
   * - 6
     - ``SRAM_SBE``
     - corrected bank words (readout and scrub)
   * - 7
     - ``SRAM_DED``
     - double-bit bank words (readout and scrub)
   * - 8
     - ``DL_PRBS``
     - good downlink frames with a PRBS error in their user bits, counted in
       cycle t_last + 6
   * - 9
     - ``WATCHDOG``
     - watchdog events, counted in cycle 9n + 1 for an event at enable n
   * - 10 to 12
     - ``ALIGN_RESYNC0`` to ``2``
     - cycles in which aligner core k disagreed with the vote

.. list-table::
   :header-rows: 1

   * - Offset j
     - Counter
     - Counts
   * - 0
     - ``CHECK_FRAMES``
     - counted frames
   * - 1
     - ``CHECK_HEADER``
     - counted frames whose header is not exactly that of their code
   * - 2
     - ``CHECK_CORRECTED``
     - codewords corrected
   * - 3
     - ``CHECK_SYMBOLS``
     - symbols corrected
   * - 4
     - ``CHECK_UNCORRECTABLE``
     - uncorrectable codewords
   * - 5
     - ``CHECK_COMPARE``
     - payload bits that differ from the frame builder's
   * - 6
     - ``CHECK_PRBS``
     - PRBS-31 errors in checked payload bits
   * - 7
     - ``CHECK_LOCK_LOSS``
     - unlocks of the frame finder

.. list-table::
   :header-rows: 1

   * - Offset k
     - Counter
     - Counts
   * - 0
     - ``CLKMON_MISSING``
     - missing edges
   * - 1
     - ``CLKMON_DOUBLED``
     - edges at a spacing of 2 to 4
   * - 2
     - ``CLKMON_EARLY``
     - edges at a spacing of 5 to 7
   * - 3
     - ``CLKMON_EDGE_CHANGES``
     - changes of the settled edge cycle
   * - 4
     - ``CLKMON_OFFSET_CHANGES``
     - locked offset changes
   * - 5
     - ``CLKMON_WINDOWS_LOST``
     - finished windows that found the held copy full

Units u for the disagreement counters are 0 ingest, 1 buffer, 2 scheduler,
3 staging, 4 frame builder, 5 encoder, 6 aligner, 7 decoder, 8 fast command,
9 slow control, 10 register file, 11 monitor and reset tree, 12 check unit,
13 clock-phase monitor, 14 configuration broadcast (``SEU_BCAST`` at
``0x002E``). The frame timer's cells count as the frame builder's.

The broadcast's registers are plain registers, not shadowed, and refuse writes
while the unit is busy (see Busy and refused writes). Their fields follow the
rule of the burst fields, so ``0x0040`` written to ``BCAST_CONTROL`` stores
length 1 and ``0x0021`` stores 32. The mask bits of channels N and above read
zero and ignore writes, so ``BCAST_MASK_HIGH`` reads zero in builds of 16
channels or fewer.

The signed fields of the clock-phase monitor (D_e and its range in four bits,
D_o and its range in seven) are two's complement, and the bits above each
field read zero. A write of any value to a register marked clear empties it at
the edge that ends the cycle of the access and is answered with status
``0x00``.

Upset monitor
~~~~~~~~~~~~~

Every voted cell compares its three copies in every cycle, and every unit
reports the OR of its cells' disagreements. An upset of one copy in cycle t
(the copy holds the inverted value at the edge that ends cycle t) is outvoted,
and the copy reloads from the vote at that edge, so its unit disagrees in cycle
t only. The monitor registers the disagreement of each unit in cycle d as an
event in cycle d + 1. The latency is the same for every unit.

.. list-table::
   :header-rows: 1

   * - Cause
     - Disagreement
     - ``seu_alarm_o`` high from
     - Counters
   * - upset of one copy of a voted cell in cycle t
     - unit u in cycle t
     - cycle t + 2
     - ``SEU_*`` of unit u plus one, read from cycle t + 2
   * - upsets in two units in cycle t
     - both units in cycle t
     - cycle t + 2
     - each unit's ``SEU_*`` plus one
   * - upset of one bit of a SEC-DED word of the slow-control agent in cycle t
     - unit 9 in cycle t
     - cycle t + 2
     - ``SEU_SC`` plus one, read from cycle t + 2
   * - upset of one bit of the open word or roll-back word of an ingest channel
       in cycle t
     - unit 0 in cycle t + 1
     - cycle t + 3
     - ``SEU_INGEST`` plus one, read from cycle t + 3
   * - upset of the second flop of reset synchronizer k in cycle t
     - reset tree in cycles r = t and r + 1
     - cycle r + 2
     - ``SEU_MONITOR`` plus two, read from cycle r + 3
   * - upset of the first flop of reset synchronizer k in cycle t
     - reset tree in cycles r = t + 1 and r + 1
     - cycle r + 2
     - ``SEU_MONITOR`` plus two, read from cycle r + 3

The slow-control agent holds its six priority-queue entries and its stored
request and reply as SEC-DED words, which are decoded and written back in every
cycle. A word whose syndrome is neither zero nor ``0x03`` counts as a
disagreement of unit 9 in that cycle, so a flipped bit is corrected at the edge that ends its cycle and
is counted once, like an upset of a voted copy.

Every ingest channel holds its open word and its roll-back word as SEC-DED
words, which are decoded and written back in every cycle, including cycles in
which the channel clears, rolls back or no longer needs their bytes. A cycle in
which the syndrome of either word of any channel is neither zero nor ``0x03``
is registered and counts as a disagreement of unit 0 in the next cycle. A bit flipped in cycle t
is thus corrected at the edge that ends cycle t and counted once, for cycle
t + 1, in the same way as a disagreement of an ingest cell in cycle t + 1.
Flipped bits in several such words in one cycle count once.

The ingest passes its queued words and its bypass word on as codewords without
decoding them. A flipped bit in one of these words is never a disagreement. It
is corrected and counted in ``SRAM_SBE`` if the word is read or scrubbed later,
and not counted if the word is discarded or replaced first.

A unit's ``SEU_*`` counter advances by one for every cycle in which any of its
cells disagrees, so two upsets in one unit in one cycle count once, and an
upset of one copy always counts exactly once. ``ALIGN_RESYNC0`` to ``2`` count
the disagreement of aligner core k directly, from cycle d + 1.

An upset in the first flop of a synchronizer reaches the second flop at the next
edge. A synchronized reset that is low in cycle r resets copy k of every voted
cell, which then holds its reset value in cycle r + 1 and reloads from the vote
at the edge that ends it. Whether a copy's reset value differs from the vote
depends on the state, so the monitor counts a cycle in which the three
synchronized resets differ, and the cycle after it, for unit 11 alone. In those
two cycles no other ``SEU_*`` counter and no ``ALIGN_RESYNC`` counter advances,
even for an upset of another unit.

A watchdog event at frame enable e acts on the alarm as a disagreement in cycle
e, so the alarm is high from cycle e + 2.

A write of ``CONTROL`` with bit 2 set, whose register access is in cycle w,
clears the alarm, which is low from cycle w + 2. A disagreement in cycle w, or a
watchdog event at an enable in cycle w, sets the alarm again in the same edge,
so it stays high. A disagreement in cycle w + 1 or later raises it again from
its cycle plus two. In general, ``seu_alarm_o`` is high in cycle c exactly when
some disagreement or watchdog event in a cycle d no later than c - 2 has no
alarm clear with its access in a cycle w with d < w <= c - 2.

A write to a ``SEU_*`` counter in cycle w clears it from cycle w + 1. The event
of a disagreement in cycle w - 1 is then lost, and disagreements from cycle w
on are counted.

The staging unit also disagrees in the cycle after it reads a ring word with an
error, as given under Ring errors in the staging engine section.

Poisoned words
~~~~~~~~~~~~~~

A SEC-DED word that is rewritten every cycle cannot correct a double-bit
error, and re-encoding the data as read would hide it. Such a word is written
back poisoned instead: its data bits as read, with the check bits of that data
with bits 0 and 1 inverted. Its syndrome is then ``0x03``, which every decoder
of the block reads as a double-bit error. Poisoning applies to the open and
roll-back words of every ingest channel and to the entries of the priority
queue.

Codeword bits 0 to 63 hold the data and bits 64 to 71 hold check bits 0 to 7.
In a bank, ingest or ring word the byte at region address 8w + k lies in bits
63 - 8k down to 56 - 8k. In a priority-queue entry message byte k lies in bits
8k + 7 down to 8k, and the bytes past a status message are zero. The code's
parity-check columns are given under Buffer banks.

A word whose syndrome in cycle t shows a double-bit error other than ``0x03``
is poisoned at the edge that ends cycle t, whatever that cycle writes into it
(a clear included), and so is every copy taken from it in cycle t (a commit or a roll-back between the two ingest
words, or a priority message taken by the frame builder). A word stays
poisoned while bytes are written into it and when a commit or a roll-back
copies it. It is clean again only when it is cleared, when a clean word
replaces it, or, for an ingest open word, when the first byte of a new word is
written into it, because the rest of the register then holds no byte that is
used.

A shortened packet writes its bytes into the roll-back word. If that word is
poisoned, the word completed again is queued poisoned, and so is the open word
that follows, unless the short packet writes byte 0 of a new open word, which
then holds only its bytes and is clean.

A double-bit upset in cycle t is counted as a disagreement once, like a
single-bit one, in the cycle given above. A word whose syndrome is exactly
``0x03`` is never counted, so a poisoned word counts nothing while it stays
poisoned. A double-bit upset whose two columns add up to ``0x03`` (check bits
0 and 1, or data bits 2 and 3, for example) therefore poisons the word without
being counted, and is cleaned like a poisoned word by a write in its own
cycle. Such a write replaces the word or its unused bytes, so no changed byte
is sent.

A poisoned ingest word that is completed is queued and written to its bank as
it is, and one read through the bypass is returned as it is. The staging engine
therefore finds a double-bit error in it, counts it in ``SRAM_DED`` and cuts
the burst before it, with a marker, as under Double-bit error cut. Every burst
that reads the word is cut there until the word is written over in the next
lap of the region.

The frame builder copies a priority message whole, and pops its entry, in the
cycle in which it chooses the message's record, and the header's length is
taken from that copy. An entry that is poisoned in that cycle is sent as a
damaged message: 8 bytes, byte 0 ``0x00`` and bytes 1 to 7 as stored. The back
end discards it. A message that the entry held is thus lost but never sent
changed, and it is not counted in ``SC_LOST``.

The agent's stored request and reply are decoded and written back in every
cycle too. A double-bit error there in cycle t clears both at the edge that
ends cycle t, as a reset does, and is counted once. A request checked for a
duplicate in cycle t is then executed as a new request, never answered from
the damaged store.

A further upset of a poisoned word can turn its syndrome into that of a
single-bit error, which is then corrected into a clean word with the wrong
data. That takes three upsets in one word, as it does for a bank word.

Channel registers
~~~~~~~~~~~~~~~~~

Channel c has its registers at ``0x0100 + 16c``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0
     - ``CH_CONTROL``
     - RW, W1
     - 1
     - 0 enable, 1 channel reset (write one), 2 zero suppression
   * - 1
     - ``CH_STATUS``
     - RO, W1C
     - 0
     - 0 pending, 1 overflow (write one to clear), 2 in transfer, 3 reset
       pending
   * - 2
     - ``BURST_ACTIVE``
     - RO
     - 128
     - active burst size
   * - 3
     - ``COUNT_ACTIVE``
     - RO
     - 1
     - active transfer count
   * - 4
     - ``COUNT_SHADOW``
     - shadow
     - 1
     - transfer count; 0 stores 1
   * - 5
     - ``BURST_SHADOW``
     - shadow
     - 128
     - burst size; 0 stores 1, above 128 stores 128
   * - 6
     - ``OVERFLOWS``
     - counter
     - 0
     - requests that found the pending flag set
   * - 7
     - ``BAD_PACKETS``
     - counter
     - 0
     - packets that failed their CRC
   * - 8
     - ``DROPPED``
     - counter
     - 0
     - packets that did not fit in the region, counted in the cycle after the
       length byte
   * - 9
     - ``READ_POINTER``
     - RO
     - 0
     - read pointer P
   * - 10
     - ``COMMIT_POINTER``
     - RO
     - 0
     - commit pointer K as visible to the scheduler (see Commit visibility)
   * - 11
     - ``SUPPRESSED``
     - counter
     - 0
     - packets removed or shortened by zero suppression

Downlink PRBS check
~~~~~~~~~~~~~~~~~~~

With ``DL_CONTROL`` bit 0 set, the user bits of every good frame with valid user
bits are checked as a PRBS-23 (x^23 + x^18 + 1) stream: a user bit is in error
if it differs from the XOR of the user bits 18 and 23 positions earlier in the
stream of checked bits. A frame with any error is counted in ``DL_PRBS``.

Any other delivered frame is a gap: a bad frame, a good frame without valid
user bits, or any frame while bit 0 is clear. The stream of checked bits starts
again after a gap, as after reset. Bits with fewer than 23 checked bits before
them since reset or the last gap are not checked, so the first checked frame
after a gap checks only its last user bit (``dl_user_o[0]``) against its own
earlier bits, and the frames after it are checked in full. Frames lost while
the aligner is unlocked always leave a gap, because the first frame delivered
after them has no valid user bits.

Bit 0 is taken for a frame in cycle ``t_last + 3`` of that frame, so a write
whose register access is in cycle w applies to frames with ``t_last + 3 > w``.

Resets
------

A write-one reset whose register access is in cycle w reaches the uplink in
cycle t_w = w + 1, and is said below to be written in that cycle.

.. list-table::
   :header-rows: 1

   * - Reset
     - Takes effect
     - Clears
     - Keeps
   * - ``rst_ni``
     - at once
     - everything
     -
   * - uplink core reset
     - first frame enable T after the write
     - ingest state and queued words, pointers, scheduler contexts, the
       round-robin pointer (to channel 0), pending channel-reset markers, held
       bursts, staging ring and queue, frame builder records, the message and
       start of the configuration broadcast
     - downlink, slow-control agent, register file, priority queue, code
       announcement, code in force and pending change, encoder state, frame
       phase and frame number, clock-phase monitor, broadcast registers and
       counters
   * - channel reset
     - first frame enable T' after the write at which the channel holds no
       burst
     - that channel's ingest, queued words, pointers and context
     - everything else
   * - priority reset
     - first frame enable with no burst staging
     - active transfer and round-robin pointer
     - everything else

Uplink core reset
~~~~~~~~~~~~~~~~~

Written in cycle t_w, it takes effect at the first frame enable T after t_w.
Every channel discards its input in cycles t_w + 1 to T and hunts for idle from
cycle T + 1. At T, the data or marker record in flight is completed: the header
bytes not yet taken are sent as stated, and its remaining payload bytes are
zero, so a marker whose reason byte had not been taken carries reason ``0x00``.
The frame builder holds the header of the record it is sending, so
emptying the staging queue at T does not change it. A priority record in flight
completes normally.
Next, one marker with reason ``0x03`` and zero bytes dropped is sent for every
channel, channel 0 first, ahead of every other record except a code
announcement. The scrambler, the frame phase and the frame number keep running,
so the back end never loses the frame or the record stream.

A core reset that takes effect while core-reset markers of an earlier one are
still pending discards them and sends the full set again, channel 0 first. A
core-reset marker in flight at T is completed as above, and the back end
handles it as given under Back-end rules. Each such core reset thus adds up to
6N marker bytes ahead of the priority queue (see Priority messages).

Channel reset
~~~~~~~~~~~~~

Written in cycle t_w, it discards channel c's input from cycle t_w + 1 and stops
new grants to it from the next frame enable. Its held bursts complete and
their records are emitted. At the first frame enable T' at which it holds no
burst, the channel is cleared: its pointers are set to zero, its region is
empty, the bytes it held (``K - P``) are reported in a marker with reason
``0x02``, and it hunts for idle from cycle T' + 1. If the previous
channel-reset marker of the channel is still pending at T' (its record has not
begun), the new bytes are added to it, and the 16-bit count wraps at 65,536.
Otherwise a new marker is sent. A
channel that holds no burst is cleared at the first frame enable after the
write.

First access after a reset
~~~~~~~~~~~~~~~~~~~~~~~~~~

After ``rst_ni``, a byte in cycle 0 is seen by the hunt, and a downlink byte in
cycle 0 is bit positions 0 to 7. After an uplink core reset or a channel reset,
a byte in cycle T + 1 (or T' + 1) is seen by the hunt.

A broadcast start whose register access is in cycle 0 after ``rst_ni``, or in
cycle T + 1 after an uplink core reset or an abort, is accepted. In mode 0 its
first bit goes out in cycle 90 + L after ``rst_ni``. After a core reset or an
abort that abandoned a message it goes out in cycle h + 90, that is T + 90 + L,
or T + 99 for L = 0, after a core reset. Slow control reaches the block only
once the downlink has locked, so the first access after ``rst_ni`` comes after
cycle 90, and an access in cycle T + 1 after a written core reset cannot occur,
because requests are at least 45 cycles apart. The watchdog's core reset and an
abort can be followed by an access in cycle T + 1. A channel reset or a
priority reset changes nothing for a start in any cycle.

Watchdog
~~~~~~~~

The watchdog judges every payload at the enable after it. Payload n passes a
record boundary if any record begins in it, idle records of the fill, markers
and code announcements included. A payload that only continues one record
passes none. The frame builder reports the boundaries of payload n to the
monitor in cycle 9n + 9, the cycle of enable n + 1 (see Internal interfaces).

In record mode the watchdog counts the payloads judged since the last one that
passed a record boundary. At the enable n at which the count reaches 16, so
that none of the payloads n - 16 to n - 1 passed one, the watchdog counts an
event, raises the alarm and applies an uplink core reset. The core reset acts
as one written in cycle 9n + 1, so it takes effect at enable n + 1. The count
then starts again from zero, and a further event can follow at enable n + 16.
The longest record, 132 bytes, spans at most nine payloads in FEC8, so a
working link always passes a boundary in time.

Outside record mode the count stays at zero and no event is counted. When
record mode is loaded at enable n, the count starts again from zero, so the
earliest event is at enable n + 16.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - staging read and ingest write on one bank in one cycle
     - the read goes first, the write waits
   * - two ingest writes on one bank
     - round-robin over channels, per bank
   * - scrub and any other access
     - the scrub waits; its write-back is cancelled if a write reached the word
       after the scrub read
   * - staging read of a word that is still queued in the ingest
     - served from the ingest in the same cycle, whether or not the word is
       written to its bank in that cycle
   * - shadow write and active load in one cycle
     - the active copy takes the old shadow value, and the new one loads at the
       next load (see Channel state)
   * - counter event and clear in one cycle
     - the clear wins and the event is lost
   * - write of a channel's suppress bit or of ``SUPPRESS_KEEP`` while the
       channel receives a packet
     - the packet keeps the pair latched at its length byte
   * - second CRC byte of a suppressed packet and a length byte in the next
       cycle
     - the length byte is tested for fit and stored after the shortened
       packet, or at the old commit pointer for KEEP = 0
   * - roll-back or shortened packet and a staging read of the word that holds
       the commit pointer
     - a read requested up to cycle t + 1 is looked up before the roll-back
       (t is the cycle of the second CRC byte)
   * - overflow event and overflow clear in one cycle
     - the flag stays set
   * - request and grant of one channel at one enable
     - the grant clears the pending flag and the request sets it again
   * - several records ready at one boundary
     - the order of record selection above
   * - grant handed to the staging engine in cycle 9n + 3 and release of an
       older burst in the same cycle
     - both take effect; the released entry and words count as free from the
       next frame enable
   * - double-bit errors in several words of one burst
     - the first one in stream order, from the word holding P and wrapping at
       the end of the channel's region, sets the cut
   * - double-bit errors in several ring words that hold bytes of one record
       (of the cut length for a cut record)
     - one marker with reason ``0x04`` follows the record, with the cut's
       bytes dropped if it was cut
   * - damaged record whose marker has not begun, and an uplink core reset
     - the marker is dropped with the burst, and the back end discards the
       record's packets on the core-reset markers
   * - reply and status message queued in one cycle
     - the reply first
   * - uplink core reset at T while the core-reset markers of an earlier one
       are pending
     - the pending markers are discarded, the marker in flight is completed
       with its payload bytes not yet taken zero, and one marker is sent for
       every channel again, channel 0 first, ahead of the queued messages
   * - pop and a new message meeting a full queue in one cycle
     - the message is dropped and counted in ``SC_LOST``, because the pop frees
       its entry only from the next cycle
   * - reply and status message both dropped in one cycle
     - both are counted in ``SC_LOST``, the second one cycle later
   * - disagreement or watchdog event and alarm clear in one cycle
     - the alarm stays set
   * - switch frame of a pending change and a new requested code at one enable
     - the switch takes effect first, and the requested code is compared with
       the new code in force
   * - code write while a change is pending
     - the pending change stands, and the requested code is compared again at
       its switch enable (see Code changes)
   * - ``UP_MODE`` write while a code change is pending
     - the active mode is held until the switch enable, where it loads after
       the switch
   * - code announcement, core-reset markers and queued priority messages at
       one record boundary
     - the announcement first
   * - code announcement and the write's own reply
     - the reply is available from the enable that acts on the write, and the
       announcement from the next one
   * - channel reset and uplink core reset pending together
     - the core reset acts first and the channel reset is then complete
   * - channel clear or core reset and the channel's flags
     - the pending flag clears and the overflow flag stays
   * - check enable and inject once in one write, internal source
     - the first frame taken is injected
   * - check counter addition and clear in one cycle
     - the counter is zero
   * - uplink core reset, priority reset or channel reset while the check unit
       is active
     - the unit goes on decoding the words it takes, because no soft reset
       reaches it
   * - clock-phase window finishing and a release access in one cycle
     - the finished window is held
   * - clock-phase window finishing while the held copy is full
     - the window is discarded and counted in ``CLKMON_WINDOWS_LOST``, and its
       number is used up
   * - new W or edge enable first applying to the frame after a window's last
       frame
     - the window finishes and is held or discarded as usual. If the edge
       enable is still set, the next window starts with the new W
   * - clock-phase alarm event and alarm clear in one cycle
     - the alarm stays set
   * - edge or offset record and a write of its range register in one cycle
     - the range is empty and the recorded value is lost
   * - reference or limit load at enable e and an edge whose sample lies in
       frame e
     - the edge is judged with the old values, although it is found after the
       load
   * - aligner unlock and relock between two offset records
     - the next locked record is compared with the last locked offset, so a
       relock at another offset counts one change
   * - uplink core reset, priority reset or channel reset during a clock-phase
       window
     - the monitor goes on, because no soft reset reaches it
   * - broadcast start whose access is in the first cycle in which the unit is
       not busy (e_R + 1)
     - the start is accepted, and in mode 0 with L unchanged its first bit
       goes out in cycle e_R + 91, ten frames after the last stop bit, as a
       repeat would
   * - write to a broadcast register in cycle e_R, the last cycle of the last
       stop bit
     - refused with status ``0x02`` and counted, because the unit is busy up
       to and including e_R
   * - ``BCAST_SENT`` count in cycle e_k and a write of ``BCAST_SENT`` in the
       same cycle
     - the counter is zero and the send is not counted
   * - refused write and a write of ``BCAST_REFUSED`` in one cycle
     - cannot occur, because the agent makes one register access per cycle
   * - uplink core reset at enable T and a broadcast start whose access is in
       cycle T
     - if the unit is busy in cycle T the start is refused with ``0x02`` and
       counted, and the message is abandoned. Otherwise the start is accepted
       after the reset and sends as any other
   * - uplink core reset while a start waits for its launch cycle or its bunch
       count
     - the start is abandoned, nothing is sent or counted, and bit 2 of
       ``BCAST_STATUS`` is set
   * - uplink core reset at enable T or an abort at T = w + 1, with the last
       stop bit of a send ending in cycle T
     - that send is complete and counted. The unit is aborted, with bit 2 set,
       only if a repeat remains, and the lines then stay high
   * - abort and start (``BCAST_START`` bits 1 and 0) in one write
     - while busy the unit is aborted and no message starts. While not busy a
       message starts
   * - start in mode 1 whose access is in a cycle in which ``bcnt_o`` equals B
     - s is the cycle of phase L whose predicted count for cycle s + 4 is B,
       if it is at or after the earliest cycle a, and otherwise the same cycle
       of the next orbit
   * - BC0 that moves ``bcnt_o`` while a start waits for B
     - the start goes out at the first cycle at or after a that meets the rule
       with the counter as moved
   * - start, in either mode, whose earliest cycle is set by the idle point
       (q + 90 > w + 3)
     - the unit is busy and waiting from cycle w + 1, and the first bit goes
       out at the first permitted cycle at or after q + 90
   * - channel reset or priority reset while a message goes out
     - the message goes on unchanged, on every masked line
   * - retried start (a duplicate request)
     - answered with the stored reply and not executed again

Internal interfaces
-------------------

The units are connected by the packed structs of ``kk_pkg``, passed as type
parameters where a unit is generic. Every unit takes ``clk_i``, the three
reset nets ``rst_ni`` (``kk_rst_t``) and, where it holds SEC-DED registers,
the voted reset ``rst_vote_ni``. Every unit reports ``mismatch_o``, the OR of
its voted cells' disagreement bits, to the monitor. The slow-control agent adds
the error flags of its SEC-DED words, the ingest adds those of its open and
roll-back words one cycle later, the staging engine adds the registered error
flag of the ring words that it reads, and the reset tree reports the
disagreement of the three synchronized resets separately.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Signals
     - Contract
   * - frame timer
     - all uplink units
     - ``frame_en``
     - high in cycles 9n from cycle 0
   * - ingest c
     - scheduler
     - ``kk_ingest_status_t``
     - ``commit_ptr`` in cycle T covers packets whose last byte was in a cycle
       up to T - 4. ``held_ptr`` in cycle T is the commit pointer K after
       every packet whose last byte was in a cycle up to T - 1, including a
       commit that a clear in cycle T overrides, and gives the marker count at
       a channel reset. ``request`` is high in cycle T when ``commit_ptr``
       differs from the value covered at the previous enable; ``bad_packet``
       and ``drop`` events come one cycle after the byte that causes them
   * - scheduler
     - ingest c
     - ``kk_ingest_ctrl_t``
     - ``read_ptr`` changes in cycle T + 1 for an advance at enable T;
       ``discard`` drops input bytes; ``clear`` (one cycle, at T or T') empties
       the channel and starts the hunt
   * - register file
     - ingest c
     - ``kk_suppress_t`` (the channel's suppress bit and KEEP)
     - the values after the register access of cycle w, from cycle w + 1
   * - ingest c
     - register file
     - suppressed event
     - one cycle after the second CRC byte of a suppressed packet, like
       ``bad_packet``
   * - ingest c
     - buffer manager
     - write valid, ready, ``kk_bank_wr_req_t``
     - oldest queued word; a word is gone when ready is high with valid
   * - ingest c
     - buffer manager
     - ``kk_open_word_t``
     - row that the scrubber must skip
   * - scheduler
     - staging
     - grant: valid, channel, start P, commit ``K_g``, active burst size,
       ``pkt_left``, ``since_flag``
     - in cycle 9n + 3 for a grant at enable n, for one cycle
   * - staging
     - scheduler
     - room, and per channel staging and holding bits
     - sampled at each enable; staging excludes the burst completing at that
       enable, holding includes it and every burst not yet released
   * - staging
     - scheduler
     - done: valid, channel, read pointer, ``pkt_left``, ``since_flag``
     - in the cycle of the completion enable n + 5, the values after the burst
   * - staging
     - buffer manager, every ingest
     - ``kk_rd_req_t``
     - one read per cycle, broadcast
   * - ingest c
     - buffer manager
     - ``kk_byp_rsp_t``
     - one cycle after the request: hit and codeword of a word the ingest
       still holds, looked up in the request's cycle
   * - buffer manager
     - staging
     - ``kk_rd_rsp_t``
     - three cycles after the request, corrected data from the ingest on a hit
       and from the bank otherwise, with its error flags
   * - staging
     - frame builder
     - ``kk_rec_head_t``, ``kk_rec_pull_t``
     - head of the oldest ready record and its next four payload bytes; the
       builder takes up to four bytes a cycle and marks the last
   * - scheduler
     - frame builder
     - ``kk_chm_t`` and a pop
     - lowest pending channel-reset marker
   * - scheduler
     - frame builder, staging, configuration broadcast
     - core clear
     - one cycle at the enable T of an uplink core reset
   * - slow-control agent
     - frame builder
     - valid, ``kk_prio_msg_t``, pop
     - oldest queued priority message
   * - frame builder
     - encoder
     - ``kk_payload_t``, valid, ``kk_up_code_e``
     - the payload for enable n and its code, valid in cycle 9n + 9, with
       bytes 18 to 25 zero in FEC8
   * - frame builder
     - upset monitor
     - boundary
     - high in cycle 9n + 9 if a record begins in payload n, and low in every
       other cycle
   * - code schedule
     - frame builder, agent, register file
     - ``kk_code_state_t``
     - frame number, code in force, pending change and switch frame as
       examined at enable n, from cycle 9n + 1 to the next enable
   * - code schedule
     - frame builder
     - announcement load: valid, code, switch frame
     - one cycle, in cycle 9n + 1 after the enable n that set a change
       pending
   * - code schedule
     - frame builder
     - active ``UP_MODE``
     - loaded at enable n by step 2 of Code changes, from cycle 9n + 1
   * - aligner
     - decoder
     - ``kk_dl_frame_t``
     - a delivered frame in cycle t_last + 1
   * - decoder
     - aligner
     - verdict valid, bad
     - in cycle t_last + 3, applied by the aligner in t_last + 4
   * - aligner
     - decoder
     - ``locked``
     - voted lock state, sampled by the decoder in cycle t_last + 4, after the
       frame's verdict
   * - decoder
     - fast-command unit, agent
     - ``kk_dl_fields_t``
     - in cycle t_last + 6, with the lock state after the verdict
   * - agent
     - register file
     - ``kk_reg_req_t``, ``kk_reg_rsp_t``
     - request for one cycle; response in the next cycle
   * - register file
     - units
     - ``kk_reg2hw_t``, ``kk_ch_reg2hw_t``
     - active copies and one-cycle write-one pulses; ``UP_MODE`` and the
       per-channel burst and count are the shadow values, and the code schedule
       and the scheduler hold their active copies
   * - units
     - register file
     - ``kk_hw2reg_t``, ``kk_ch_hw2reg_t``
     - status values and one-cycle event pulses for the counters
   * - register file
     - check unit
     - ``kk_chk_reg2hw_t``
     - active copies from cycle 9e + 1; ``inject_once`` and one
       ``counter_clear`` bit per counter, for one cycle, in the cycle of the
       write access
   * - check unit
     - register file
     - ``kk_chk_hw2reg_t``
     - its counters and the fields of ``CHECK_STATUS``, read directly
   * - encoder
     - check unit
     - ``up_data_o``, ``up_frame_o``
     - the output register, in the cycle in which the port shows it
   * - frame builder
     - check unit
     - ``kk_payload_t``, valid, ``kk_up_code_e``
     - the encoder's input, payload n and its code in cycle 9n + 9
   * - ``kk_sync_tmr``
     - clock-phase monitor
     - voted ``clk_mon_i``
     - in cycle c the value of ``clk_mon_i`` captured at the edge that ends
       cycle c - 2, and 1 in cycles 0 and 1
   * - frame timer
     - clock-phase monitor
     - ``frame_en``
     - high in cycles 9n from cycle 0
   * - aligner
     - clock-phase monitor
     - ``locked``, locked offset
     - voted state, the values that ``DL_STATUS`` returns in the same cycle,
       taken in cycles 9n
   * - register file
     - clock-phase monitor
     - ``kk_clkmon_reg2hw_t``
     - active copies from cycle 9e + 1; release, alarm clear,
       one range clear per range and one ``counter_clear`` bit per counter,
       for one cycle, in the cycle of the write access
   * - clock-phase monitor
     - register file
     - ``kk_clkmon_hw2reg_t``
     - status, current values, ranges, held copy and counters, read directly
   * - clock-phase monitor
     - slow-control agent
     - clock alarm
     - OR of the three alarms, taken at the enable of each status message
   * - check unit
     - its decoder core
     - word valid, index, word; solve, code; ``kk_chk_dec_t``
     - word w of a frame in cycle c + w, where c = t0 + 1; the frame's code in
       cycle c + 19, or no solve if the frame is not taken; the result in
       cycle c + 42, one cycle
   * - register file
     - configuration broadcast
     - ``kk_bcast_reg2hw_t``
     - buffer, mask, length, repeat count, start mode, B and L as stored, from
       cycle w + 1 after an access in cycle w; ``start`` for one cycle, in the
       cycle of an accepted start access; ``abort`` for one cycle, in cycle
       w + 1 after an abort access in cycle w while the unit is busy
   * - configuration broadcast
     - register file
     - ``kk_bcast_hw2reg_t``
     - ``busy``, which the register file uses in the same cycle to refuse
       writes, the other bits of ``BCAST_STATUS``, and a one-cycle ``sent``
       pulse in cycle e_k
   * - fast-command unit
     - configuration broadcast
     - bunch count and its step
     - in cycle c, from voted registers, the value of ``bcnt_o`` in cycle c and
       the number d (1 to 9) for which ``bcnt_o``, counting on without a BC0,
       shows its next value from cycle c + d
   * - frame timer
     - configuration broadcast
     - ``frame_en``
     - high in cycles 9n from cycle 0
   * - reset tree
     - configuration broadcast
     - ``rst_ni`` (``kk_rst_t``)
     - one synchronized reset for each copy of the unit's voted cells
