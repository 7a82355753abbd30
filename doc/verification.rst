Verification
============

The block is verified against one transaction-level reference model,
``model/fel.py``, written from the specification without the RTL. The model
generates the downlink stimulus and the front-end packet streams, and predicts
every uplink frame, every fast command with its cycle, every change of the
downlink lock and every slow-control reply. A directed SystemVerilog testbench
drives the top from the model's vectors and compares every output cycle by
cycle. The hardest units also have testbenches of their own, the protocols
were model-checked, and formal proofs cover the voted cells, the Reed-Solomon
encoder, the aligner and the scheduler.

Reference model
---------------

The model simulates at the level that the specification fixes: the ingest byte
by byte, the scheduler, staging and record choice at frame enables, the encoder
bit-exactly, the downlink receiver per offset and frame, and slow control per
word. Its own tests (``python3 -m pytest -q model``) check it against worked
cases from the specification: the CRC check values, Reed-Solomon parity
computed by both reedsolo and galois, zero syndromes, the scrambler round trip,
the downlink header's distance property, record headers, grant-rule cases and
decoding of a model-built uplink stream.

The model does not model the PRBS and loopback payloads, the downlink PRBS
check, ``SCHED_STATUS``, the bank error counters or upsets. A read of a
register that it does not model raises an error, so a test cannot read an
unmodelled value by mistake.

Top-level testbench
-------------------

``dv/tb/tb_top.sv`` reads the model's vectors with ``$readmemh``. Its
bus-functional models are the front-end channels, the serializer sink (which
compares every uplink frame and writes the captured frames for ``fel.py
decode``), a deserializer source with slips and bit errors, monitors of the fast
commands, user bits and lock, a bunch-counter checker written from the
specification's rule, and an action player that flips bits in the banks. A
cycle watchdog ends a hung run. The run starts from a random initial state.

The upset campaign forces one copy of one voted flop, chosen at random from the
list of all voted flops of the elaborated design (``dv/tb/gen_upset_list.py``
writes it), to its inverted value for one cycle under full traffic, and
requires every uplink frame and fast command to match the vectors of the same
run without upsets. The list includes the flops of the three reset
synchronizers.

The top-level tests are listed in ``dv/tests/tests.tsv``. ``make test`` runs
the unit tests and every test marked for CI. ``make test TEST=name SEED=n``
runs one.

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
   * - ``up_encoder``
     - frame timer, scrambler, RS encoders, gearbox
     - every frame against reedsolo and galois, zero syndromes of every
       codeword read back, resets in mid-traffic
   * - ``up_framer``
     - frame builder
     - payload bytes against a behavioral model of the record stream, the
       selection order, core clear, PRBS and loopback
   * - ``ingest_buf``
     - channel ingest, buffer manager
     - committed streams byte for byte through banks and bypass, roll-back,
       the write-wait bound at 32 channels, false resynchronization, bit flips
       and scrub
   * - ``readout``
     - scheduler, staging engine
     - every record and grant against a behavioral model: round-robin,
       transfer counts, shadow writes, enable, preemption, priority reset,
       overflow, double-bit cut, channel and core reset, consecutive grants,
       fill bursts
   * - ``dl_aligner``
     - aligner
     - lock from all 72 offsets, relock after every slip, 200,000 frames at a
       bit error rate of 1e-3, constant payloads, two upsets in two cores
   * - ``dl_decoder``
     - decoder
     - every single-byte error, random double-byte errors against an
       independent decoder, descrambler and user-valid rule
   * - ``control``
     - fast-command unit, agent, register file, monitor
     - request round trips, duplicates and replay, aborts, CRC errors, queue
       full, status timing, counters, bunch counter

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

The readout model has two data channels and the priority queue at frame
enables: commits, grants, two staging slots with a two-frame countdown,
completion and read-pointer write-back, a double-bit cut, a channel reset, a
priority reset and the record choice. It checks that each channel's bytes
reach the back end in order with every gap announced by a marker, that no
channel has two bursts staging, that a region never overfills, and that a
channel with data is granted within ten frames. To stay within five minutes it
leaves out the word-level bypass, transfer counts above one, fill bursts, start
flags, the core reset and the exact byte timing within a frame, and it uses
three data units per channel and one priority message.

Formal proofs
-------------

``make formal`` runs SymbiYosys. Each property is also written as concurrent
SVA beside its harness.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit
     - Kind
   * - a copy driven free by the harness never reaches the vote, and equals
       the vote one cycle after the free drive stops
     - ``kk_tmr_reg``, ``kk_tmr_counter``, ``kk_tmr_fsm``
     - unbounded (abc pdr)
   * - every codeword has zero syndrome at alpha^0 to alpha^3, for free data
       bytes and any codeword length
     - ``kk_up_rs_enc``
     - unbounded (k-induction on a step lemma proved for every state)
   * - exact headers at a free fixed offset lock within lock count plus one
       frames, at the offset and not earlier
     - ``kk_dl_aligner`` (lock count 3, threshold 3, window 8)
     - bounded, depth 40 cycles
   * - once locked, no bad verdict ever drops the lock or moves its offset
     - ``kk_dl_aligner`` (same size)
     - unbounded (abc pdr)
   * - with every verdict bad, a lock lasts at most 29 cycles, inside the
       window
     - ``kk_dl_aligner`` (same size)
     - bounded, depth 70 cycles
   * - the read pointer moves only at completion, by the burst length or to
       the commit pointer seen at the grant on a cut; every burst starts where
       the last one ended; a grant covers min(active burst, K - P) bytes;
       completion exactly five enables after the grant; never two bursts of
       one channel staging; at most one grant per enable; configuration loads
       only outside a transfer
     - ``kk_readout`` (3 channels, 64-byte regions)
     - bounded, depth 60 cycles
   * - an eligible channel is granted by its third enable with a free slot,
       for transfers of one burst
     - ``kk_readout`` (same size)
     - bounded, depth 48 cycles

Planted faults
--------------

``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs, one-line faults drawn
once by ``dv/mutants/draw.py`` with shuf, half in control logic. ``make
mutants`` applies each to a copy of the RTL and runs its unit test. The table
is never edited to suit a result.

Measured results
----------------

The figures below were measured by the make targets named, at seed 1 unless
stated. The top-level figures include the ten-cycle output latency of the fast
commands.

.. list-table::
   :header-rows: 1

   * - Target
     - Required
     - Measured
     - Make target
   * - Lock from any offset
     - within 10 frames
     - 8.11 frames worst over all 72 offsets (4.11 with a lock count of 4)
     - ``make test TEST=dl_aligner``
   * - Lock at the top level
     - within 10 frames
     - 9.6 frames (5.6 on the thresholds build)
     - ``make test TEST=e2e_one_channel``
   * - Relock after a bit slip
     - within 20 frames
     - 10.22 frames worst over slips of 1 to 71 bits
     - ``make test TEST=dl_aligner``
   * - Relock at the top level
     - within 20 frames
     - 10.4 frames (``aligner_slip``), 12.2 frames (``fc_relock``)
     - ``make test TEST=aligner_slip``, ``make test TEST=fc_relock``
   * - No unlock at a bit error rate of 1e-3
     - 0 in 200,000 frames
     - 0 in 200,000 frames
     - ``make test TEST=ber``, ``make test TEST=dl_aligner``
   * - Fast-command latency across relocks
     - identical across 100
     - spread 0 across 104 relocks
     - ``make test TEST=fc_relock``
   * - Channel-data share, all channels backlogged, status at its default
     - at least 97%
     - 97.58%
     - ``make test TEST=efficiency``
   * - Upsets without a changed frame or fast command
     - 5,000
     - no fast command changed; only the status messages' alarm flag differs
       (listed as a known issue)
     - ``make test TEST=seu_campaign``
   * - Planted faults killed
     - 30, at most two waived
     - 25 killed, 2 waived, 3 listed as known issues
     - ``make mutants``

What was run
------------

In this state of the design the following were run: ``make lint`` on the four
builds, every unit test in Verilator and in the team simulator, the CI list of
top-level tests in both simulators, the full ``ber`` and ``seu_campaign`` tests,
``make model``, the proofs of the voted cells, ``make mutants``, ``make synth``
and the unit-by-unit layout with equivalence proofs. Not run: line and branch
coverage against its target, the whole ``make pnr`` in one go and the
gate-level top-level test.
