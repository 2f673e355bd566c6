Pigeonhole-FH top-level test plan
=================================

The top-level testbench drives ``pfh_top`` in Verilator from C++ and checks
every record, request and register read against the transaction-level
reference model. Stimulus comes from pcap files that scapy writes at test
time, so the frames you debug are the frames on disk, and tshark decodes the
same files to check the match table. Tests and the model are written from
the Pigeonhole-FH interface specification alone.

Testbench
---------

The testbench is one C++ program per build, compiled from ``dv/harness`` and
the reference model in ``dv/model``. Verilator builds the design with
``--assert --x-assign unique --x-initial unique``, and every run uses
``+verilator+rand+reset+2`` with the test's seed, so the design starts from
random state with its assertions on. The memory macros are simulated by the
models in ``dv/models``, which drive unknown read data in every cycle without
a read, write cycles of the one-port macros included. The platform's own
models do the same in every cycle in which the macro is not enabled.
Verilator turns that data into a random value, which stays the same through
a run.

.. list-table:: Testbench components
   :header-rows: 1

   * - Component
     - Behavior
   * - Line MAC model
     - One per line. Paces 64-bit beats at 25 Gb/s (large build) or 10 Gb/s
       (small build), charging 8 bytes of preamble, 4 bytes of FCS, 12 bytes of
       inter-frame gap and the padding of short frames. A frame starts no earlier
       than its pcap time plus the line's skew. Frames can be lost or sent with
       ``tuser`` on the last beat, by frame number or at random. A frame that a
       test appends can hold ``tvalid`` low for a set number of cycles before
       any of its beats.
   * - Time of day
     - ``ptp_tod`` is a free-running counter, ``0x0001000000000000`` plus the cycle.
   * - Recovery server
     - Takes requests on ``m_req`` under random ``tready``, checks their four-beat
       layout, and answers from its own pcap copy of the feed after a set delay
       and with a set loss. It sends the prefix beat and the payload on ``s_rcv``
       with random gaps in ``tvalid`` and obeys ``s_rcv_tready``. A packet that
       a reset cuts after its prefix beat is abandoned, and the next one starts
       with its own prefix beat.
   * - AXI4-Lite master
     - Uses the constants and macros of the register header only. Write address
       and write data start after independent random delays, and ``bready`` and
       ``rready`` are delayed at random. A feed is enabled only after ``STATE``
       reads ``FLUSHING`` clear.
   * - Record sink
     - Drives ``m_rec_tready`` high or at random, and checks that a stalled record
       holds its data.
   * - Protocol checks
     - Every ready and valid output is low while ``rst_n`` is low, and
       ``s_line_tready`` is high in every other cycle.
   * - Invariant checks
     - See below.
   * - Model replay
     - Feeds the model every reset, register access, accepted frame (with the
       acceptance cycle of each beat), recovered packet and record departure
       in cycle order. It then compares records per feed in order, recovery
       requests per feed in order, and every register read and write response
       the model can predict. Records that were in flight when a reset came may
       be missing, so before a reset the block's records need only be the start
       of the model's list. A feed's records and requests up to a disable are
       compared the same way, and those after the next enable as a new list. A
       ``FEED_CTRL`` write is handed to the model in the cycle its response
       became valid. A frame cut by a reset is handed to the model at its first
       beat after the reset. Only the beats of such a frame that follow the
       reset are handed over, as a new frame with ``ptp_tod`` of the first of
       them. A microcode or jump table write, or a swap, made between the last
       byte of the last message that used the bank and the departure of that
       message's record may find the bank busy or free, and so may an enable
       while the feed may still be flushing. The replay takes the block's
       response for these and prints how many it took that way.
   * - Decode check
     - Runs tshark on every line pcap and checks that each message record of the
       block and of the model comes from a frame whose decoded destination
       address and port the match table maps to the record's feed on the record's
       line.
   * - Watchdog
     - A test stops with a failure after 3,000,000 cycles, after 20,000 cycles
       without an AXI4-Lite response, or when a wait for traffic runs out.

The three invariants are checked at the end of every traffic test, once the
block has been quiet for 2,000 cycles. Every traffic test also reads all
counters, so that the replay compares them with the model.

.. list-table:: Invariant checks
   :header-rows: 1

   * - Invariant
     - How it is checked
   * - Live units of a feed strictly increase and appear at most once
     - Message records are taken in output order per feed. Out-of-order records
       are exempt from the ordering but not from the once-only rule. A gap record
       must start after the last unit emitted. Units that an error record gives
       back may leave again, while units it names as released by a frame error
       stand. A session record or a reset starts the check over. The checker
       module ``pfh_output_chk``, bound to ``pfh_top`` in every build, asserts
       the same order on ``m_rec_tdata`` as records are accepted. It takes
       each feed's numbering mode from its ``FEED_CTRL`` writes, keys a record
       by its unit under per-message numbering and by unit and message index
       under per-packet numbering, skips out-of-order records, and starts over
       at a session record, at an enable and in reset. ``dv/faults/run.sh``
       shows that it fires on a repeated unit with a higher index (see
       `Output checker fault`_)
   * - Every unit below the tracker's pointer is emitted or inside one gap record
     - ``NEXT_SEQ`` is read through the registers, and every unit from
       ``FIRST_SEQ`` (or the first unit seen) up to it must carry a message record
       or lie in exactly one gap record, counting only records since the last
       reset and session record. An error record for an oversize message, an
       unknown type or the step limit stands for its message. Units of empty
       per-packet packets are exempt.
   * - Held plus free blocks equal the store
     - ``HELD`` of every feed plus ``STORE_FREE`` must equal 4,096 blocks (large)
       or 512 blocks (small).

Output checker fault
~~~~~~~~~~~~~~~~~~~~

``dv/faults/run.sh`` copies the tracked files to ``build/faults/copy``,
renames ``pfh_top`` there to ``pfh_top_core`` and puts
``dv/faults/pfh_rec_fault_top.sv`` in its place under the name ``pfh_top``.
The wrapper passes every port through, except that it rewrites the sixth
live message record of feed 0 to repeat the unit of the record before it
with the next message index. It then runs ``le32_pair`` (per-message
numbering) in the small build of the copy and passes when the output
checker's ``live_units_increase`` assertion names the repeated unit. The
product is never changed. You can give another checker file in ``CHECKER``
to compare.

.. list-table:: Planted repeated unit
   :header-rows: 1

   * - Checker
     - Result
   * - Keyed by unit and index in both modes
     - Missed. The test failed on the testbench's own checks (the model
       comparison, the ``NEXT_SEQ`` coverage and the tshark match), while the
       testbench's once-only check, which keys records the same way, also
       missed the repeat
   * - Keyed by numbering mode
     - Fires: ``feed 0 live record unit 5 index 4 does not follow unit 5
       index 3``

Latency is measured per message from the cycle the line accepted the beat
holding the message's last byte to the first cycle its record is valid.

Running the tests
-----------------

You run everything with ``make test``, which calls ``dv/run_tests.sh``. The
runner checks that Verilator, g++, python3 with scapy and tshark are present,
writes the case pcaps, builds both testbenches in parallel, runs every line of
``dv/tests/tests.list`` on the builds it names, prints each test's log in
list order with the summed cover points, and ends with a line such as
``21 passed, 3 failed``. Logs go to ``build/dv/logs`` unless you give the
runner another folder as its argument.

A test that fails and is listed in ``dv/tests/known_issues.txt`` is still run
and reported, and is counted as failed, but it does not make the run fail
when its row names every kind of failure that its log shows. A row holds the
build and test name, the kinds it excuses, and the reason. The runner takes
the kinds from the ``FAIL:`` lines of the log: ``records:N`` and
``requests:N`` for a record or request of feed ``N`` that differs from the
model, ``drops:N`` for frames of feed ``N`` that a line dropped,
``delivery:N`` for units of feed ``N`` that a line delivered and the block
never emitted, ``counts``
for the sum of duplicates and late copies, ``reads`` and ``writes`` for
register accesses, ``invariant:N`` for
the invariant checks, ``timeout``, ``stopped`` and ``other``, plus
``assert`` for a checker assertion, ``unprinted`` for failures past the
400 that a test prints, and ``abort`` for a test that ends without its
closing line. Any other failure, or a listed test that fails in a way its
row does not name, makes the run fail. A missing tool, a testbench that does
not build, a time-out or a test that prints no ``PASS`` line counts as a
failure.

Both testbenches are built at the same time, each with ``make -j`` over
every core (``BUILD_JOBS`` overrides the count). Verilator splits the
generated C++ into small files (``--output-split 5000
--output-split-cfuncs 500``) so that the compile spreads over the cores, and
everything but the Verilator runtime library is compiled at ``-O1``. The
object folders stay in the output folder, so a run in the same folder
compiles only the files that changed since the last one. The assertion and
random initial-state options are the same as above.

To run one test by hand after a build::

   build/dv/obj_small/tb_small +test=trim +seed=21 +verilator+rand+reset+2 +verilator+seed+21

The program needs ``PFH_ROOT`` (the repository) and ``PFH_BUILD_DIR`` (the
runner's output folder, which holds the cases) in its environment. Extra
Verilator options can be given to the runner in ``VERILATOR_FLAGS``, and the
number of tests run at once in ``JOBS``.

A test name in ``tests.list`` may carry a label after a dot, such as
``loss_random.3``. The testbench runs the test named before the dot, and the
whole name keys the log, the coverage files and the known-issue list, so one
test can stand in the list on several seeds.

Wire formats
------------

The team's three formats are defined below. Their microcode is kept as text
in ``dv/tests/cases`` (``bin64.uc``, ``le32.uc``, ``stopbit.uc``), assembled
by the testbench over the microword fields of the register header, and loaded
into the protocol slot numbered like the feed. The ``microcode`` test runs
every message of each format's case through the model's engine, checks that
none gives an error or a field error, checks the fields of every bin64 add
order, and fails when a format averages more than 3 microwords per message.

.. list-table:: Microwords per message
   :header-rows: 1

   * - Format
     - Per message type
     - Average in the test cases
   * - bin64
     - add 1, cancel 1, trade 2
     - 1.32 (32-byte average message)
   * - le32
     - add 1, delete 1, execute 2
     - 1.24 (32-byte average message)
   * - stopbit
     - new order 2, cancel 2
     - 2.00 (23-byte average message)

Format 1, bin64
~~~~~~~~~~~~~~~

Big-endian fixed binary with a 64-bit packet sequence and per-packet
numbering. ``HDR_LEN`` is 16, the length field is the 2-byte big-endian
field at message byte 0 with no adjustment, the minimum message length is
24 and the type byte is at offset 2.

.. list-table:: bin64 header
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 3
     - Session ID, 32 bits
   * - 4 to 11
     - Packet sequence, 64 bits
   * - 12 to 15
     - Message count, 32 bits

.. list-table:: bin64 messages
   :header-rows: 1

   * - Type
     - Length
     - Layout after length and type
   * - ``0x41`` add order
     - 32
     - 3 side, 4 instrument (4), 8 order ID (8), 16 price (8, signed, 1e-4), 24 quantity (4), 28 reserved (4)
   * - ``0x58`` cancel
     - 24
     - 3 reserved, 4 instrument (4), 8 order ID (8), 16 quantity (4), 20 reserved (4)
   * - ``0x54`` trade
     - 40
     - 3 aggressor side, 4 instrument (4), 8 trade ID (8), 16 price (8, signed, 1e-4), 24 quantity (4), 28 reserved (4), 32 match time (8)

Format 2, le32
~~~~~~~~~~~~~~

Little-endian binary with 32-bit per-message sequence numbers. ``HDR_LEN``
is 12, the length field is the 1-byte field at message byte 0, the minimum
message length is 16 and the type byte is at offset 1.

.. list-table:: le32 header
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 3
     - Session ID
   * - 4 to 7
     - Sequence of the first message, 32 bits
   * - 8 to 11
     - Message count

.. list-table:: le32 messages
   :header-rows: 1

   * - Type
     - Length
     - Layout after length and type
   * - ``0x61`` add
     - 32
     - 2 flags (2), 4 order ID (8), 12 instrument (4), 16 price (4, signed, 1e-2), 20 quantity (4), 24 time (8)
   * - ``0x64`` delete
     - 16
     - 2 flags (2), 4 order ID (8), 12 instrument (4)
   * - ``0x65`` execute
     - 48
     - as add, then 32 match ID (8), 40 contra order ID (8)

Format 3, stopbit
~~~~~~~~~~~~~~~~~

Stop-bit integers with ASCII prices and 64-bit per-message sequence numbers.
The header is little-endian binary because the header decoder reads fixed
offsets. ``HDR_LEN`` is 16, the length field is the 1-byte field at message
byte 0, the minimum message length is 4 and the type byte is at offset 1.
Fields start at message byte 2, and every field ends with a byte that has
bit 7 set.

.. list-table:: stopbit header
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 3
     - Session ID, little-endian
   * - 4 to 11
     - Sequence of the first message, little-endian
   * - 12 to 15
     - Message count, little-endian

.. list-table:: stopbit messages
   :header-rows: 1

   * - Type
     - Fields
   * - ``0x4E`` new order
     - instrument (integer), order ID (integer), quantity (integer), price (ASCII decimal, up to 4 decimals), side (one ASCII character)
   * - ``0x43`` cancel
     - instrument (integer), order ID (integer)

Record bodies
~~~~~~~~~~~~~

All three programs write the same body layout, so one consumer can read
every format.

.. list-table:: Body layout written by the team microcode
   :header-rows: 1

   * - Body bytes
     - Field
   * - 0 to 3
     - Instrument
   * - 4
     - Side (bin64, stopbit) or flags (le32, bytes 4 and 5)
   * - 8 to 15
     - Order or trade ID
   * - 16 to 23
     - Price, signed, 1e-8
   * - 24 to 27
     - Quantity
   * - 28 to 35
     - Match time (bin64 trade) or contra order ID, low word (le32 execute)
   * - 32 to 39
     - Time (le32 add) or match ID (le32 execute)

Test cases
----------

``dv/tests/cases/gen_cases.py`` writes one folder per build and case, with a
pcap per line, a pcap copy per feed for the recovery server and a
``case.txt`` that lists the match entries, the format of each feed and the
case parameters. Feed ``f`` uses group ``239.1.0.(f+1)`` on side A and
``239.2.0.(f+1)`` on side B, both at UDP port ``20000 + f``. In the large
build feed ``f`` arrives on lines ``2f`` (A) and ``2f + 1`` (B). Every test
has a fixed seed in ``tests.list``, and the generator's seed is printed.

The ``targets`` case, written by ``dv/tests/cases/gen_targets.py``, loads
every feed of a build at line rate. The large build carries ``bin64`` on feed
0, ``le32`` on feed 1 and ``stopbit`` on feeds 2 and 3, and the small build
carries ``stopbit`` on its one feed. Each feed holds at least 20,000
messages, and each message is drawn from the larger or the smaller types of
its format so that the running mean stays at 32 bytes (``bin64`` 24 to 40
bytes, ``le32`` 16 to 48, ``stopbit`` about 6 to 38). Nine packets in ten
fill 1,100 to 1,472 payload bytes and the rest at most 600. Both lines of a
pair carry the same packets, and the pcap times place every frame back to
back at 25 Gb/s (large) or 10 Gb/s (small) after 8 bytes of preamble and SFD,
4 bytes of FCS and 12 bytes of gap, so a lost frame leaves its slot empty and
the skew between the lines stays fixed. These pcaps use nanosecond times.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``microcode``
     - The three formats through the model's engine, as above
   * - ``reg_map``
     - ID, BUILD, every reset value and counter, read-write and read-only
       fields, SLVERR on unmapped addresses and on reads of write-only windows,
       an absent feed, refused feed register writes while enabled
   * - ``match_stage``
     - A staged MATCH_GROUP has no effect until MATCH_CTRL commits the entry,
       seen through the packets counter of the line
   * - ``latch``
     - NEXT_SEQ low read latches the high word across a 32-bit carry
   * - ``first_cycle``
     - A beat on every line, a prefix beat on ``s_rcv``, a write and a read, all
       presented in the first cycle after reset and accepted in it
   * - ``reset_first_beat``
     - Line 0 starts a frame and reset follows in the next cycle, while line 1
       starts a frame in the first cycle after reset. The line counters are read
       before the block is configured again (line 0's frame must count once, as
       the filter checks classify its beats after the reset, and line 1's as
       dropped for want of a match entry), and then the pair case must pass
       untouched
   * - ``reset_empty``
     - After a reset and a fresh configuration of feed 0 (``bin64``), the
       first frame of line A carries an empty UDP payload in 42 bytes, and
       that of line B an empty payload padded to 60 bytes. Forty ``bin64``
       packets follow on both lines, B 150 cycles behind A. After a second
       reset, only the match entries, ``HDR_LEN`` 16 and the enable of feed 0
       are written, so its session, sequence and count fields keep their
       reset values, and each line sends two payloads shorter than the header
       (1, 10 and 15 bytes). The records and every counter, read after each
       part, must match the model. The test also fails when the model could
       not predict one of these reads, or when the feed counted no malformed
       packet in either part
   * - ``start_gap``
     - The pair case with its first 21 packets lost on both lines, so the feed
       starts held behind a gap from ``FIRST_SEQ`` and recovers it through the
       server. This is the traffic that follows the reset in ``reset_traffic``,
       without the reset
   * - ``reset_axil``
     - Reset between a write address and its data, with a read response waiting
       and with a write response waiting, then random accesses
   * - ``reset_traffic``
     - Reset while line A, and often line B, is in the middle of a frame. New
       frames are held while the block is configured again, so that no decision
       falls within 128 cycles of the feed enable, and then the pair case runs
       on. Every frame cut by the reset is printed, and no record after the
       reset may carry an ingress time from before it
   * - ``in_order``, ``le32_pair``, ``stopbit_pair``
     - One feed pair, B skewed by 300 cycles, no loss
   * - ``duplicates``
     - Repeats on both lines
   * - ``trim``
     - A delivers 100 to 104, then B delivers 100 to 109
   * - ``same_cycle``
     - Identical frames on both lines in the same cycles
   * - ``wrap``
     - 32-bit sequences across ``2^32``
   * - ``backpressure``
     - ``m_rec_tready`` high in 35% of cycles. The large build runs four feeds on
       eight lines, with 60 idle cycles after every frame so that the stalled
       output still keeps up and no line drops a frame
   * - ``overload``
     - As ``backpressure`` but at full line rate, so that the lines drop frames.
       The model does not follow these drops, so only the three invariants are
       checked
   * - ``malformed``
     - On line A, a bad IPv4 checksum, a count above the messages present within
       the length bound, a count beyond the bound, a count below the messages
       present and a payload shorter than the header. Line B carries good copies.
   * - ``framing``
     - On line A, a message running past the payload, a zero length, a message
       over 128 bytes and a type without a jump table entry. Line B carries good
       copies, and the model must reach an error record of each cause
   * - ``match``
     - Zero, one and two VLAN tags, frames to other ports and groups, a shadowed
       match entry
   * - ``latency``
     - One feed of 32-byte messages with at least 64 idle cycles between packets.
       Prints every build's worst latency against the 40-cycle limit
   * - ``loss_skew``
     - About 1% loss on each line, never on both, B skewed by 1,500 cycles. No gap
       record may appear
   * - ``frame_error_leading``
     - Frame errors on the leading line, B skewed by 600 cycles. No gap record may appear
   * - ``recovery_stall``, ``recovery_publish``
     - Packets lost on both lines, recovered through the server under request and
       recovered-packet backpressure, under each policy
   * - ``two_ranges``
     - A packs two units a packet and loses 102 to 103 and 106 to 107, then B
       delivers 100 to 109 in one packet
   * - ``session_change``
     - The session ID changes while an old-session packet lost on both lines is
       being recovered
   * - ``over_quota_stall``
     - Stall policy, quota of 96 blocks, one packet lost on both lines and never
       answered. The model must reach a gap record with cause quota
   * - ``return_to_direct``
     - The light-load case with one packet recovered. Messages well after the
       recovery must again meet the 40-cycle limit
   * - ``bank_swap``
     - One feed of 40-message packets back to back, with ``bin64`` active and
       ``bin64_alt`` (other body layout and action codes) in the shadow bank.
       The bank is swapped 100 beats into packet 3. Packet 3 must use the old
       bank and later packets the new one. Writes to the old bank and a second
       swap are made while packet 3 still arrives and must be refused.
       ``BANK_BUSY`` is polled until free. It must read busy before packet 3's
       last beat and free once packet 3's last record has left
   * - ``gap_table_stall``, ``gap_table_publish``
     - One message a packet, every other packet lost from the second to the
       34th, no recovery. Stall holds all 17 gaps, so the 17th declares the
       oldest with a gap record. Publish-through with a hold of 2,337 cycles
       has published the oldest, so it gets an abandoned-gap record. Both end
       after every abandon deadline
   * - ``defer_head``
     - A sends 30 units in one packet with a frame error on its last beat. B's
       copy of its last five units is deferred, and B's next packet is ready
       behind it. The copy must fill the unit given back, then B's next packet
       follows. A second round repeats this without the frame error
   * - ``session_high_water``
     - Stall policy, a hold of 200,000 cycles, a quota of 96 blocks, one
       old-session packet lost on both lines and 80 new-session packets. The
       old session must end through the high-water mark, long before its hold
       time
   * - ``inserted_backpressure``
     - Large build. Four feeds under publish-through with packets lost on both
       lines of every feed, ``m_rec_tready`` high in 35% of cycles, and a
       recovery server that loses 30% of its answers, so gap, abandoned-gap and
       out-of-order records of several feeds meet at the output
   * - ``full_load_latency``
     - Every feed at full line rate on both lines, 20 to 40 add orders of 32
       bytes a packet (four feeds in the large build, one in the small).
       Prints the worst and mean latency against the 40-cycle limit, and every
       message must be measured
   * - ``catch_up``
     - Large build. The full-load case with ten packets of feed 0 lost on both
       lines and recovered under the stall policy. Prints the worst and mean
       latency of feeds 1 to 3 during the catch-up against the 40-cycle limit
   * - ``engine_order``
     - Large build. Four ``le32`` feeds on both lines, B skewed by 100 cycles,
       one packet every 170 cycles on each line, and ``m_rec_tready`` high in
       half the cycles. Every slot runs ``le32_long``, whose programs take 1
       microword (delete), 2 or 19 (add, on a taken or untaken branch) and 35
       (execute, with a branch that is never taken), so a short message
       finishes ahead of a long one before it on the same feed. The test counts
       those places per feed through the model's engine and fails if a feed has
       none. Feed 2 pauses for 1,500 cycles before its packet 60, and its slot is
       swapped in the pause to the same program with every action code raised by
       0x10. Records of feed 2 must come from the old bank below the pause and
       from the new bank from it on, and every feed's records are compared with
       the model in order
   * - ``random_formats``
     - Generated formats with their microcode and messages, as described below.
       Fails when fewer than 95% of the cases agree with the model
   * - ``full_rate``
     - The ``targets`` case on both lines of every pair, B not skewed, the
       record output always ready. A beat that ``s_line_tready`` leaves
       waiting counts as an overrun and fails the test, as does any dropped or
       malformed count on a line or feed. Prints records per cycle, the engine
       busy fraction and the worst and mean latency of every message against
       the 40-cycle limit
   * - ``skew_loss_none``, ``skew_loss_half``, ``skew_loss_edge``
     - The ``targets`` case under publish-through with a hold of 4,250 cycles,
       B skewed by 0, 2,125 and 4,050 cycles. Every line loses 1% of its frames
       (rounded to a whole frame), placed by a shuffle from its own generator
       seeded from the test seed and the line, so the two lines lose
       independently.
       Every message that either line delivered must leave exactly once, never
       out of order, and no gap or abandoned-gap record may cover it. Units
       lost on both lines go to the recovery server and are exempt from these
       checks only. Any overrun, dropped or malformed count fails, as in
       ``full_rate``
   * - ``store_envelope``
     - The ``targets`` case under the stall policy with the same 1% loss and B
       skewed 25% past the time a feed's stored packets take to fill its reset
       quota up to the high-water mark at line rate. The hold time is twice the
       skew, so the quota is reached first. Every gap record must have cause
       quota, and the gaps counter of each feed must equal its gap records
   * - ``output_stall_drop``
     - The ``targets`` frames sent in rounds, one frame on every line at the
       start of each round, with ``m_rec_tready`` high in 17% of cycles
       (large, 160 rounds of 768 cycles) or 2% (small, 120 rounds of 1,536
       cycles), under the stall policy. The hold time is 5.5 rounds and the
       recovery server answers after 1.5 rounds, so every deadline and
       recovered packet falls half a round away from the line decisions.
       After each round every line's packets and dropped counters are read.
       Each frame must add exactly one to one of them, and the frames counted
       as dropped are handed to the model as having found no FIFO room. Fails
       if no frame is dropped
   * - ``drain_deadline``
     - Stall policy, no recovery answers, 100 idle cycles after every
       frame, B skewed by 4,000 cycles (5,000 in the small build), hold and
       abandon 600 cycles above the skew. A loses packets 20 and 50, B brings
       packet 20 late and loses 21 to 50. Once packet 20's fill leaves,
       ``m_rec_tready`` is high in 1% of cycles until 200 cycles after packet
       50's abandon deadline, so the drain of 21 to 49 is still leaving when
       it falls due. The gap record of packet 50 must meet the bound under
       Gaps, timers and policies
   * - ``short_fills``
     - Stall policy with the le32 format, a hold of 1,000 and an abandon time
       of 5,000 cycles. The first packet of one message from packet 40 on is
       lost on both lines, and every recovery request for it is answered 300
       cycles later with a copy that carries a frame error, except a copy
       that would arrive within 250 cycles of the abandon deadline. The gap
       record must still come at the first abandon deadline, within the same
       bound
   * - ``publish_give_back_front``
     - Publish-through with the le32 format, a hold of 1,500 and an abandon
       time of 20,000 cycles, no recovery answers and beats paced back to
       back. Line A sends units 100 to 103, then 104 to 113 with a frame
       error and its last beat held back until 800 cycles after the latest
       cycle at which the hold deadline of the gap 114 to 123 can fall due.
       Line B sends only 124 to 127, which is stored and opens that gap while
       A's packet is in flight. The request for 114 to 123 must leave at or
       after its hold deadline and before A's last beat. Unit 113 is given
       back in front of the gap, so its request must leave at least a hold
       time after A's last beat and after the first request. The gap record
       of 113 must follow the frame error record, the gap record of 114 to
       123 (cause hold expiry) must follow it and leave no earlier than a
       hold time after A's last beat, and the records of 124 to 127 must
       follow both. Line A's 128 to 131 comes once both gaps are published
   * - ``drain_copies``
     - Stall policy with the le32 format and no recovery answers. A loses
       unit 101 and stores twelve packets of 20 messages behind it. B fills
       101, then sends 36 one-message copies of units in the stored run, then
       one packet that reaches five units past it, which A sends 400 cycles
       later. The copies must be duplicates on B and the new units must come
       from B, as the Defer rule gives once only drained packets are in
       flight. Prints how many copies were decided while the run drained
   * - ``drain_copies_stall``
     - ``drain_copies`` with ``m_rec_tready`` high in 10% of cycles. Fails
       unless every copy and the reaching packet complete their headers
       before the last record of the stored run leaves
   * - ``feed_disable``
     - Stall policy with the le32 format, holds of 100,000 cycles and no
       recovery answers. A loses packets 1 and 10 of feed 0 and stores 2 to 9
       and 11 to 13, and B fills packet 1. Once the first drained record
       leaves, ``m_rec_tready`` goes low, feed 0 is disabled and the output
       runs again. Two packets of feed 0 arrive while it is disabled, and
       ``STATE`` is polled until ``FLUSHING`` clears. At most two records of
       feed 0 may leave after the disable point. The feed is then enabled
       with ``FIRST_SEEN`` and B sends packet 5 again, which must start the
       feed afresh. In the large build feeds 1 to 3 run clean traffic on
       both lines throughout, and their records must match the model
   * - ``give_back_fill``
     - The le32 pair case with B skewed by 400 cycles. Packet 40 ends with a
       frame error on A and is lost on B, and A loses packet 41. The units of
       packet 40 that were not emitted are given back and wait for the
       server, so the gap in front of packet 41 has no packet before it when
       B's copy of packet 41 fills its start. Every unit must still be
       emitted in order. Run on the small build only
   * - ``reset_held``
     - The pair case under the stall policy, reset seven times with packet 40
       lost on both lines. The resets fall while the held run behind it waits,
       in the drain that follows the recovered packet with ``m_rec_tready``
       high in 5% of cycles, while the recovered packet is half taken on
       ``s_rcv``, while line B's fill of packet 40 has records waiting at a
       stalled output, while a recovery request waits with ``m_req_tready``
       low, after two beats of a request, and while the feed, disabled with
       its held run in the store, still reads ``FLUSHING``. Each reset comes
       with the lines between frames.
       For 200 cycles after it no record or request may be valid, and then
       ``STORE_FREE`` must read the whole store, ``HELD``, ``STATE``,
       ``NEXT_SEQ``, ``SESSION`` and ``FEED_CTRL`` of every feed must read
       zero apart from the direct-mode bit, and every counter must read zero.
       The feed is configured again and fresh traffic follows. After the last
       reset the whole pair case runs with packets lost on one line and on
       both, and must match the model record for record. No record or request
       may leave after a reset before a feed is enabled again, and no record
       may carry an ingress time from before the reset
   * - ``reset_session``
     - The session change case, reset while the change is pending and twelve
       new-session packets of line A wait behind the old session's missing
       unit, with no session record yet. The reset state is checked as in
       ``reset_held``, and then the whole case runs again and must match the
       model, with its session change after the reset
   * - ``reset_session_held``
     - ``reset_session`` with two reads before the reset. ``HELD`` must equal
       the blocks of the old-session packets behind the loss plus those of
       every new-session packet once, and line B's duplicates counter must
       count every frame B has sent, because a copy of held units is a
       duplicate at its own decision
   * - ``drained_framing``
     - Stall policy with the le32 format, a hold of 3,000 and an abandon time
       of 6,000 cycles, recovery answers after 500 cycles. Twice, A loses one
       packet of five messages and stores the three behind it, and the middle
       one has a length past the end at its third message, while B's copies
       are good. In the first round B copies the stored packets while they
       are held and then fills the loss, so the drain gives back the rest of
       the broken packet and the packet queued behind it. Those copies were
       duplicates, so the given-back units must come from the recovery server.
       In the second round B sends its copies after the give-back, and they
       must fill the units
   * - ``drained_framing_packet``
     - ``drained_framing`` under per-packet numbering with the bin64 format
       and no recovery answers. The first stored packet that breaks has
       released two messages at its drain, so it is not given back, B's
       copies are duplicates and its last three messages are lost. The
       second breaks at its first message, so it is given back, and B's copy
       after the drain must fill it
   * - ``held_frame_error_stall``
     - The pair case at line rate under the stall policy with B skewed by
       1,500 cycles. A loses frame 40 and sends frames 41 and 43 with a frame
       error while they would be stored, so they count as lost, and B must
       fill all three units
   * - ``held_frame_error_publish``
     - The pair case at line rate under publish-through with a hold of 1,000
       cycles, B skewed by 1,500 cycles and recovery answers after 1,500.
       A loses frames 40 and 70 and sends frame 72 with a frame error, and
       B sends frame 40 with a frame error after its gap is published, so
       that out-of-order emit counts as lost and the server must fill unit
       41, while B fills units 71 and 73 out of order
   * - ``ooo_framing``
     - Publish-through with the le32 format, a hold of 1,500 and an abandon
       time of 4,000 cycles, no recovery answers. Twice, a packet lost on
       both lines is published with a gap record, and A's late copy of it
       then arrives with a length past the end at its third message, so it is
       emitted out of order and gives its last three units back. In the first
       round B's good copy follows and must fill them out of order. In the
       second round nothing does, so they must be abandoned, and B's copy
       after the abandon deadline is late
   * - ``defer_drain``
     - Stall policy with the le32 format, ``m_rec_tready`` high in 3% of
       cycles. A loses one packet and stores eight packets behind it (32
       blocks), B fills the loss, and once fewer than ``DRAIN_THRESHOLD``
       blocks are left A sends a packet of 40 messages, which is emitted
       behind the drain. B's copy of that packet completes its header while
       the packet is still arriving, so it is deferred. Line B's duplicates
       counter must still read 0 before the drain ends, and a read whose
       address is accepted 64 cycles after the last record of the packet
       behind the drain must already count the copy, which is the bound of a
       deferred copy under Decision order
   * - ``loss_random``
     - Seeded random stress of held mode under loss on the ``loss_random`` case,
       which carries ``bin64`` on feed 0, ``le32`` on feeds 1 and 3 and
       ``stopbit`` on feed 2 (large, 400 packets a feed) or ``le32`` on its one
       feed (small, 600 packets), one to five messages a packet, with the
       ``le32`` feeds starting 1,536 units below the 32-bit wrap. Every feed
       runs at full line rate on both lines. From the seed the test draws, per
       feed, the policy, a hold of 800 to 4,250 cycles and an abandon time at
       least 1,200 cycles longer, both cut so that two abandon times of line
       rate fit in the quota less the high-water mark and 64 blocks, and a
       skew of B behind A of none, the hold less 256 cycles, or anything
       between. Each line loses 0.5 to 3% of its frames independently, with
       up to two bursts of two to eight frames on one line and one to three
       bursts of two or three frames lost on both. Half the feeds get frame
       errors on 0.2 to 1% of A's frames and up to 0.5% of B's, anywhere in the
       run. A third of the feeds get a ``QUOTA`` of the high-water mark plus
       the blocks of 20 to 40% of a hold time at line rate, and two more
       bursts lost on both lines, one of up to twelve frames, so that the
       store quota declares gaps well before the hold deadline. A third of the feeds change session in the middle
       third of the run, with ``FIRST_SEEN`` set and the last packet of the
       old session and the first of the new one whole on A. A quarter of the
       other feeds are disabled in the first half of the run and enabled
       again, with ``FIRST_SEEN``, once ``STATE`` shows the flush over, and a
       quarter of the seeds reset the block there instead and configure it
       again. Both lines of a disabled feed, or every line for the reset,
       pause between frames from 200 cycles before the write or reset until
       200 cycles after the enable, and so do the recovery answers, so that no
       packet races the enable. The
       recovery server answers each feed's requests at once (20 to 300
       cycles), late (a quarter to half the time between the hold and abandon
       deadlines), 1,000 to 3,000 cycles after the abandon deadline, or never.
       The record output is always ready, ready in 80 to 97% of cycles, or
       stalled in bursts of up to 20 to 150 cycles, and ``m_req_tready`` and
       ``s_rcv_tvalid`` are random. The duplicates and late counters are read
       every 5,000 cycles while traffic runs. Every record, request and
       counter is compared with the model. A copy of old-session units
       decided between the earliest and the latest end of a session change
       may count as a duplicate or as late, and frames that a line dropped
       for lack of FIFO room are taken off the model's packets, duplicates
       and late counts of the line and its feed as a count, because the
       ports do not show which frames they were. The sum of the duplicates
       and late counters, and the packets counter, must still match exactly.
       The three invariants are checked,
       and every message that either line delivered whole must leave exactly
       once, live and outside every gap record, unless a gap record of cause
       quota names it. Gaps and errors counters must equal the gap and error
       records, no frame may be dropped or counted as malformed, and only a
       feed with a small quota may drop packets for lack of store room. Under
       per-packet numbering the rest of a packet with a frame error may be
       lost, as the specification gives. A disabled feed, and every feed of a
       seed with a reset, is judged by the model and the invariants alone.
       Seeds 1 to 40 of the random loss sweep under Measured targets run in
       both builds
   * - ``ooo_header_order``
     - The ``le32_pair`` case under publish-through with a hold of 1,000
       cycles. The longest of packets 1 to 20 is lost on both lines and the
       packets around it come on A. The server returns it 300 cycles after the
       request, and the next packet on A starts so that its header completes
       about six cycles after the recovered header and at least eight before
       the recovered last beat, which the test checks at the ports. A
       recovered header counts as complete only at its last beat, so the next
       packet is decided first and its records must come before the
       out-of-order records
   * - ``recovered_tail_order``
     - As ``ooo_header_order``, with the next packet's header aimed at two
       cycles before the recovered packet's last beat. The test checks at the
       ports that it completes one to four cycles before that beat, and the
       next packet's records must again come first
   * - ``recovery_full``
     - The ``bin64`` pair under the stall policy with a hold of 1,000 cycles
       and recovery answers after 3,000. Every packet lost on both lines
       carries 2,048 payload bytes, the most a recovered packet may carry,
       but for one short packet. One such packet is recovered first alone.
       Then six are lost together, and the record output stalls once their
       request has left, so the first of them stays in the recovery FIFO
       while the others arrive. The output stays stalled for the server's
       delay, 300 cycles a packet of the burst and 3,000 cycles more. Every
       recovered packet whose last beat was taken 64 cycles before a read of
       the feed's packets counter in the stall must be counted there, as the
       decision bound requires. Last, a full packet with a short one
       behind it and two full packets are recovered with ``m_rec_tready``
       high in 30% of cycles. The recovery FIFO must hold a whole packet of
       2,048 bytes, because a recovered header completes only at its last
       beat, so a packet offered while no earlier recovered packet is left
       in the block must be taken with no wait on ``s_rcv_tready``. The test
       takes an earlier packet as gone 1,000 cycles after its last record,
       and fails unless at least three packets meet an empty FIFO this way.
       The burst must meet a wait while the output is stalled and must be
       taken within 50,000 cycles once it runs. Every message of every lost
       packet must leave exactly once with the recovered flag. The test
       prints, for each recovered packet, its waits and the bytes taken
       before the first of them
   * - ``catch_up_share``
     - Large build. Four ``bin64`` feeds at line rate on both lines. Feed 0
       carries 40-byte trades and feeds 1 to 3 carry 24- and 32-byte
       messages averaging 30 bytes, so the whole load averages 32 bytes a
       message and feed 0 has a fifth of the records. Feed 0's line B lags
       by 2,000 cycles, within the hold time of 4,250, and its line A loses
       four packets, so feed 0 stores about ten packets behind each loss and
       drains them while the other feeds take most of the output. The other
       losses fall on one line only. No line or feed may count a dropped or
       malformed frame, no beat may wait at a line, every message a line
       delivered must leave exactly once, and no feed may issue a gap,
       error or session record. The test prints the blocks stored behind
       each loss and the output use in the 4,000 cycles after each fill. It
       fails unless feed 0 stored at least four times ``DRAIN_THRESHOLD``
       blocks behind one loss and the output was at least 70% busy after
       every fill
   * - ``lag_drain``
     - Stall policy with the ``le32`` format, one to five messages a packet,
       both lines at full line rate, B lagging by 100 cycles, the record
       output always ready and no recovery answers. Both lines lose frame
       20, whose gap is given up at its abandon deadline of 4,000 cycles
       (9,000 in the small build), and the held run behind it drains. A
       loses the first frame that starts 200 cycles after that deadline, so
       B's copy fills the oldest gap while the run still drains and is
       stored. The test reads B's packets and dropped counters in turn
       while the lines run, places any frames that found no FIFO room as
       one unbroken run and hands them to the model frame by frame. No line
       may drop a frame. Every message a line delivered
       must leave exactly once, live and in order, the one gap record must
       give up frame 20, and the run must still drain when the fill
       completes its header
   * - ``lag_drain_loss``
     - ``lag_drain`` in the large build with A also losing the 42nd frame
       after the fill, whose copy on B arrives while the fill waits. The
       skew and loss target wants that copy's units emitted with no gap
       record
   * - ``skew_drain_stall``
     - The ``skew_drain`` case: every feed carries ``stopbit`` packets of one
       to five messages of 8 to 56 bytes (zero bytes after the fields), back
       to back at line rate on both lines, with B 100 cycles behind A. Every
       feed has the stall policy, ``FIRST_SEEN``, a hold of 3,000 and an
       abandon time of 4,500 cycles and ``QUOTA`` at reset. The output is
       always ready, ``m_req_tready`` is high and no recovered packet is sent.
       Every line loses 1% of its frames, drawn from its own generator. Feed
       0 also loses frame 40 on both lines, and again the first frame that
       starts 3,000 cycles after the first drain begins. After each, A alone
       loses the frames that start 100, 800, 1,000 and 1,200 cycles after
       the drain behind that gap begins (its abandon deadline). The test
       reads every B line's packets and dropped counters in turn and places
       each run of drops for the model. No line may count a dropped or malformed frame.
       Every message a line delivered must leave exactly once, live and in
       order, no gap or abandoned-gap record may name it, and every unit
       lost on both lines below the last delivered one must be named by a
       gap record. B's first fill of each episode must complete its header
       before the held run has left
   * - ``skew_drain_publish``
     - ``skew_drain_stall`` under publish-through, with each episode's A
       losses timed from the hold deadline, where the drain begins
   * - ``wait_line_stall``
     - Stall policy with the ``le32`` format, both lines at full line rate,
       B lagging by 100 cycles and no recovery answers. Both lines lose
       frame 40, whose gap is given up at its abandon deadline of 4,500
       cycles (6,000 in the small build). A alone loses the frames that
       start 100, 800 and 1,200 cycles after that deadline and two frames in
       a row at 1,600, so B's copies fill the oldest gap while the held run
       drains, the last two one after the other. The test reads B's
       packets and dropped counters in turn while the lines run and hands
       the frames that found no FIFO room to the model. Neither line may
       drop a frame, every message a line delivered must leave exactly
       once, live and in order, and the one gap record must give up frame
       40
   * - ``wait_line_publish``
     - As ``wait_line_stall`` under publish-through with a hold of 3,000
       cycles, where both lines also lose frame 30 and the losses on A
       follow the hold deadline of frame 40. B sends its copy of frame 30
       300 cycles after that deadline, while the held run drains. Its units
       must leave once with the out-of-order flag, and the only gap records
       are the hold expiry records of frames 30 and 40 and the
       abandoned-gap record of frame 40
   * - ``wait_recovered``
     - Large build, stall policy, a hold of 425 and an abandon time of
       6,500 cycles, recovery answers after 100. Feed 0 runs at line rate,
       both lines lose frame 40, which the host cannot answer, and then the
       frame that starts 100 cycles after its abandon deadline, which the
       host answers while the held run drains. Feeds 1 to 3 send a packet
       every 200 cycles and each loses one on both lines, so their
       recovered packets come right behind feed 0's. Their records must
       leave before feed 0's held run has drained. No frame may be dropped,
       every delivered or recovered message must leave once, recovered
       ones with the recovered flag, and feed 0 gives up frame 40 only
   * - ``wait_slow_fill``
     - Stall policy with a hold of 3,000 and an abandon time of 4,000
       cycles, ``DRAIN_THRESHOLD`` 8. Both lines lose frame 20, and the
       record output stalls once the gap record has left, so the drain of
       frames 21 to 43 stays under way and ``HELD`` stays still. A sends
       frame 45, and B sends its copy of frame 44, a frame of 29 messages,
       with 400 idle cycles before its last beat. ``HELD`` must rise by
       the blocks of frame 45 and then of the fill, which is stored once
       its last byte has arrived. The output is then released, and every
       message must leave once and in order
   * - ``wait_slow_fill_few``
     - ``wait_slow_fill`` with ``DRAIN_THRESHOLD`` 4,095, so fewer blocks
       are held. The fill is emitted behind the drain and ``HELD`` must not
       rise by its blocks
   * - ``wait_fill_deadline``
     - ``wait_slow_fill`` with a hold of 1,000 and an abandon time of 2,000
       cycles and 1,000 idle cycles before the fill's last beat, so the
       hold deadline of the fill's gap falls at least 128 cycles after the
       fill's header and before its last beat. The gap is not yet filled,
       so exactly one request for its units must leave in that wait, and
       ``HELD`` must then rise by the fill's blocks
   * - ``wait_arrived``
     - As ``wait_slow_fill`` with ``DRAIN_THRESHOLD`` 4,095. A sends frame
       45 of 29 messages with a long wait before its last beat, and B's
       copy of frame 44 arrives whole behind A's header, so the fill has
       fully arrived when it is decided. ``HELD`` must rise by the blocks
       of both frames
   * - ``wait_split``
     - As ``wait_slow_fill``. A loses
       frames 44 and 45 and sends 46, then B fills the start of the gap
       with frame 44 and the rest with 45. ``HELD`` must rise by the blocks
       of each fill
   * - ``wait_quota``
     - As ``wait_slow_fill`` with the reset ``DRAIN_THRESHOLD``, run twice.
       The first pass reads how many blocks a stalled drain leaves held,
       and the second, after a reset, sets ``HIGH_WATER`` to 1 and
       ``QUOTA`` one block above those blocks and frame 45 (at least one
       above the held run), so B's copy of frame 44 does not fit. ``HELD``
       must not rise by its blocks, the feed must count no dropped packet,
       and its messages must leave once and in order
   * - ``wait_published``
     - As ``wait_slow_fill`` under publish-through with an abandon time of
       20,000 cycles, so the gap record of frame 20 publishes its gap and
       starts the drain. B then sends its copy of frame 20, a fill of the
       published gap. ``HELD`` must rise by its blocks, and its messages
       must leave once with the out-of-order flag
   * - ``more_error_copy``
     - The ``drain_more`` case, set up as ``wait_slow_fill``. A sends frame
       45, and B sends its copy of frame 44 with the frame-error flag, which
       must be dropped as lost with ``HELD`` unchanged and no record. B's
       good copy must then be stored, and every message must leave once and
       in order with one gap record for frame 20
   * - ``more_error_recovered``
     - ``more_error_copy`` with a hold of 1,000 cycles and recovery answers
       after 100 cycles once the output is stalled. After B's errored copy,
       the host answers the request of the gap of frame 44, and the
       recovered packet must be stored and leave with the recovered flag
   * - ``more_quota_last``
     - Run twice like ``wait_quota``, with ``HIGH_WATER`` 2 and ``QUOTA``
       one block above the stalled drain, frame 45 and the fill, so the
       fill's store decision crosses ``HIGH_WATER``. The fill closes the
       last unpublished gap, so no gap record of cause quota may follow
   * - ``more_quota_behind``
     - ``more_quota_last`` where A loses frame 46 and sends 47. The fill's
       store decision must declare the gap of frame 46 with cause quota,
       and B's later copy of frame 46 is dropped as late
   * - ``more_published_recovered``
     - As ``wait_published`` with recovery answers 2,500 cycles after the
       request of frame 20, so the recovered packet fills the published gap
       while the drain is held still. ``HELD`` must rise by its blocks, and
       its messages must leave once with the recovered and out-of-order
       flags
   * - ``more_short_count``
     - As ``more_error_copy`` with B's copy of frame 44 cut after 20 of its
       29 messages at a message boundary. The fill must be stored. When the
       output is released its drain ends short with a count mismatch error
       record naming the 9 missing units, frame 45 is discarded behind it,
       and B's copy of frame 45, sent after the give-back, must supply
       every record of its units. The 9 units are given up with one gap record at their abandon
       deadline
   * - ``more_short_length``
     - ``more_short_count`` with the cut 10 bytes into the 21st message, so
       the error record has cause length past end
   * - ``more_session``
     - As ``more_error_copy``, where A sends the first packet of the next
       session after frame 45 and before B's fill, so the fill is decided
       while a session change is pending. ``HELD`` must rise by both
       packets. The old session must end with frames 0 to 45 and one gap
       record for frame 20, followed by one session record and the new
       session's packets
   * - ``short_end_behind``
     - Feed 0 under the stall policy with a hold of 4,000 and an abandon
       time of 9,000 cycles, ``FIRST_SEEN`` set and no recovery answers. A
       20-byte header (session at 0, a 64-bit big-endian sequence at 4 and
       the count at 12) carries ``bin64`` messages of 100 to 120 bytes under
       per-message numbering. After A's first units, B's packet X of 12
       units has a first message whose length field reads 1, shorter than
       the field itself, and is stored behind a gap of two units. A's packet
       Y is stored behind X, and B's fill of the gap drains both. X's only
       record is its length past end error record giving back its 12 units.
       A's packet Z completes its header 30 cycles after that record left,
       and B then sends X, Y and Z again in three packets. Y must come from
       B's copy, and Z, decided after X ended, from A with message indices 0
       to 3
   * - ``short_end_behind_late``
     - ``short_end_behind`` with Z's header 70 cycles after the error record
   * - ``short_end_long``
     - ``short_end_behind`` with a 2,048-byte X and Z's header 20 cycles
       after the error record
   * - ``short_end_cut_same``
     - A's packet S of 18 units (about 2,000 bytes) is emitted in cut-through
       in direct mode, and its tenth message has a length field of 1. A's
       next packet completes its header 30 cycles after S's error record
       left, and B then sends S's given-back units and the next packet's
       again. The next packet must supply its own records
   * - ``short_end_cut_other``
     - ``short_end_cut_same`` with the next packet on B and the later copies
       on A. S's length past end record is placed at its last beat, because
       a frame error there would replace it
   * - ``short_end_cut_zero``
     - ``short_end_cut_other`` with a tenth message of zero length. Its error
       record leaves before S's last beat, so the next packet is decided
       while S's last beats still arrive
   * - ``short_end_cut_error``
     - ``short_end_cut_other`` with the frame-error flag on S's last beat.
       The only error record must be the frame error record naming the nine
       released units, and the next packet follows it
   * - ``short_end_packet``
     - ``short_end_behind`` under per-packet numbering with the ``bin64``
       format, run twice. X breaks at its first message in the first round,
       so it and Y are given back and Z must supply its own records. X
       breaks at its sixth message in the second round, so its five messages,
       Y and Z stand and B's later copies are duplicates
   * - ``short_end_zero_error``
     - The setup of ``short_end_behind``. After A's units 8,992 to 9,003, A
       sends S, units 9,004 to 9,015, in direct mode with nothing missing.
       S's second message has a length field of zero, and S carries the
       frame-error flag on its last beat. S must be emitted in cut-through.
       Its records must be the record of 9,004, the zero length error record
       of 9,005 giving back 11 units, and then the frame error record, with
       the frame-error flag, naming 9,004 as released. B then sends S whole,
       and its copies of 9,005 to 9,015 must follow. No line may drop a
       frame
   * - ``quota_drain_declare``
     - The ``quota_drain`` case in the large build, made like ``skew_drain``
       with 900 packets a feed, a hold of 3,000 and an abandon time of
       20,000 cycles, ``QUOTA`` and ``HIGH_WATER`` at reset, the stall
       policy and ``FIRST_SEEN`` on every feed, B 100 cycles behind A and 1%
       loss per line. Feed 0 loses frames 40 and 100 on both lines. The test
       works out from the frames' store blocks the stores that cross
       ``HIGH_WATER`` behind each gap, and A alone loses two frames two
       apart ahead of the second crossing, chosen so that B's copy of the
       first ends as close as it can to the crossing store. A store then
       crosses again while the second drain starts, and the gap of the
       second frame is declared before B's copy of it arrives. No line may
       count a dropped or malformed frame. Every message a line delivered
       must leave once, live and in order, except units that only B
       delivered and that a gap record of cause quota gives up, which must
       then never leave. No gap record may name any other delivered unit,
       and the model must reach the quota declaration of the second frame.
       ``tests.list`` runs seeds 102, 1 and 2, which place the two frames
       the same way (460 and 462). The small build is not run, because at
       10 Gb/s B's copy cannot end within a few cycles of a later store of
       A with a gap between them, and its drain of about 460 blocks lasts
       about as long as 31 frames take to arrive
   * - ``quota_drain_declare_pub``
     - ``quota_drain_declare`` under publish-through with a hold of 12,000
       cycles, longer than the stores take to cross ``HIGH_WATER``, so that
       each quota declaration publishes its gap. B's copy of the second
       frame that A alone lost must end before the gap record that publishes
       it leaves, while that declaration waits for the second drain. No line
       may drop a frame, and every message a line delivered must leave
       once. Units that only B delivered and that a gap record of cause
       quota names must leave after that record with the out-of-order flag
       alone, and all others live and in order. The model must reach the
       out-of-order record of B's fill. Seed 102 is run in the large build
       only, for the reasons given above
   * - ``quota_drain_fill_pub``
     - The ``quota_fill`` case, made like ``quota_drain`` with units from
       500, under publish-through with a hold of 12,000 and an abandon time
       of 20,000 cycles on every feed, B 100 cycles behind A and 1% loss per
       line. Feed 0 loses frames 40 and 100 on both lines. The test sends
       line A one frame at a time at its pcap time and reads ``HELD``. Once
       the record of the last unit in front of frame 100 has left and
       ``HELD`` comes within 6 blocks of the store that crosses
       ``HIGH_WATER``, A alone loses the next frame to start that is whole
       on B, with its next frame whole on A. The store that then crosses
       ``HIGH_WATER`` publishes frame 100's gap and starts the long drain
       behind it, A's next packets are stored behind the new gap while that
       drain runs, and one of them crosses ``HIGH_WATER`` again. B's copy
       of the lost frame must complete its header before the gap record of
       cause quota that publishes it leaves. No line may drop a frame, every
       message a line delivered must leave once, and units that only B
       delivered and that a gap record of cause quota names must leave
       after that record with the out-of-order flag alone. The model must
       reach that gap record and the out-of-order record of B's fill. Seed
       117 is run in the large build only
   * - ``declare_quota``
     - The ``drain_declare`` case (``le32``, one to three messages a
       packet), stall policy, ``QUOTA`` 300 and ``HIGH_WATER`` 150. Both
       lines lose frame 20, the store that crosses ``HIGH_WATER`` behind it
       declares its gap, and the record output stalls once that gap record
       has left, so the drain stays under way. A alone loses the frame after
       the next and sends frames behind it until a store crosses again, and
       ``HELD`` must rise by all of them. Then B sends from the lost frame
       on and A goes on, 40 more frames at line rate. ``HELD`` must rise by
       every frame, no line may drop one, and line B must count its copy of
       the lost frame as late before the output is released. The records
       must give up frame 20 and the frame A lost with cause quota, and
       every other delivered message must leave once and in order
   * - ``declare_abandon``
     - ``wait_slow_fill``'s setup on the ``drain_declare`` case with the
       reset ``DRAIN_THRESHOLD``. Both lines lose frame 44, A sends frame
       45, and the abandon deadline of frame 44 passes while the output is
       stalled. Both lines then send 40 frames at line rate, which lie in no
       gap, so ``HELD`` must rise by each and no line may drop one. The
       records must give up frames 20 and 44 at their abandon deadlines.
       The test does not check when the gap record of frame 44 is placed,
       which the specification lets wait for the drained packets
   * - ``declare_hold_publish``
     - ``declare_abandon`` under publish-through with an abandon time of
       12,000 cycles, so the hold deadline of frame 20 starts the drain and
       that of frame 44 falls due while it is held still. A then sends 40
       frames, and ``HELD`` must rise by each with no drop on line A.
       B's copy of frame 44, a fill of the published gap, follows. Its
       records must leave after the gap record of frame 44 with the
       out-of-order flag, and the only gap records are the hold expiry
       records of frames 20 and 44 and the abandoned-gap record of frame
       20. The test does not check when B's fill is decided or stored,
       because the specification lets a packet whose units lie in a gap
       wait until the deadline acts
   * - ``declare_session``
     - ``declare_abandon``'s stalled drain, after which both lines send 40
       packets of the next session, so the change starts with nothing of
       the old session missing and its end falls due at once. The new
       packets lie in no gap, so ``HELD`` must rise by each and no line may
       drop one. The old session must end with frames 0 to 43 and the gap
       record of frame 20, followed by one session record and the new
       session's packets. The test does not check when the session record
       is placed against the drain, which the specification lets wait
   * - ``declare_table_full``
     - ``declare_abandon``'s stalled drain with an abandon time of 12,000
       cycles. A alone loses frames 44, 46 and so on to 76 and sends the
       frames between, so the 17th gap declares the gap of frame 44 with
       cause gap table full. A then sends 20 frames. ``HELD`` must rise by
       every frame that A sends, the one that opens the 17th gap included,
       and no line may drop a frame. After the gaps' hold deadlines B sends
       its copies of the 17 frames. The copy of frame 44 is late, the others
       fill their gaps, and every other delivered message must leave once
       and in order. The gap of frame 44 is given up before its hold
       deadline, so it must send no request
   * - ``declare_pub_hold``
     - ``declare_hold_publish`` with B's copy of frame 44 sent before the 40
       frames, which both lines then send, B 100 cycles behind A. The copy
       fills the gap that the waiting hold deadline of frame 44 publishes,
       and 40 frames are more than the 31 packets a line FIFO holds.
       ``HELD`` must rise by the fill and by every frame of A while the
       output is stalled, and no line may drop a frame. The fill's records
       must carry the out-of-order flag and follow the hold expiry record of
       frame 44, and the gap records are those of ``declare_hold_publish``
   * - ``declare_published_fill``
     - ``declare_pub_hold`` with B's copy of frame 20 as the fill, whose gap
       was published before the hold deadline of frame 44 fell due. Frame 44
       stays lost. ``HELD`` must rise by the fill and every frame of A, no
       line may drop a frame, and the fill's records must carry the
       out-of-order flag and follow the hold expiry record of frame 44. The
       gap records are the hold expiry records of frames 20 and 44 and the
       abandoned-gap record of frame 44
   * - ``declare_head_other``
     - Among the declarations that wait for a drain, only the abandon
       deadline of a published gap can name a gap other than the oldest one
       that is not published while that gap can still be filled. A hold
       deadline under publish-through falls due only once no unpublished gap
       lies in front of its gap, and the stall policy's abandon deadline
       names the oldest gap. A full gap table also names the oldest gap,
       whose abandoned-gap record does not wait when the gap is published,
       and a session end gives up every gap of the old session. A quota
       declaration names the gap behind the oldest only while the oldest is
       being filled, and then every unit of the oldest is in flight. The
       test uses ``declare_abandon``'s stalled drain under publish-through with an
       abandon time of 4,000 cycles and ``DRAIN_THRESHOLD`` 2. The hold
       deadline of frame 20 publishes its gap and starts the drain. Both
       lines lose frame 44, A sends frame 45, and the abandon deadline of
       frame 20 falls due while the output is stalled. B's copy of frame 44
       then fills the oldest gap that is not published, and both lines send
       40 frames. ``HELD`` must rise by the fill and every frame of A, no
       line may drop a frame, and the fill's records must follow the
       abandoned-gap record of frame 20 without the out-of-order flag. The
       low threshold lies below the blocks left in the stalled drain, so
       the fill is stored rather than emitted behind the drain
   * - ``declare_head_other_emit``
     - ``declare_head_other`` with ``DRAIN_THRESHOLD`` at reset, which lies
       above the blocks left in the stalled drain of the large build, so a
       fill decided before its last byte is emitted behind the drain. Such a
       fill keeps its place in B's FIFO until the output is released, so A
       alone sends the 40 frames. ``HELD`` must rise by every frame of A,
       with or without the fill's blocks, and line A may not drop a frame
   * - ``fill_emit_stalled``
     - ``declare_head_other_emit`` with an abandon time of 12,000 cycles,
       so that no deadline is due when B's fill and A's frames are sent at
       the same cycles. The checks are those of ``declare_head_other_emit``
       without the order of the fill against the abandoned-gap record,
       which now leaves after the output is released
   * - ``session_end_wait_dup``
     - ``declare_abandon``'s stalled drain, after which A sends the first
       packet of the next session. Nothing of the old session is missing,
       so the end falls due at that packet's decision and waits for the
       drain. B then sends its copies of frame 10, emitted long before, and
       frame 43, still held in the drain. ``HELD`` must show the drain still
       under way, and line B and the feed must count both copies as late
       and neither as a duplicate, because the old session counts as closed
       from the cycle its end fell due. After the output is released the
       records are checked as in ``declare_session``
   * - ``quota_two_crossings``
     - ``declare_quota``'s first crossing and stalled drain. A alone then
       loses two frames three apart and sends the frames behind them up to
       and including the second store that leaves fewer than ``HIGH_WATER``
       blocks free, both stores lying behind the second lost frame.
       ``HELD`` must rise by every stored frame. The first store declares
       the older gap, and as if that declaration had acted the second
       declares the younger one, so B's copies of both frames, sent next,
       must both count as late. The records must give up frame 20 and both
       frames with cause quota, in that order, and every other delivered
       message must leave once and in order
   * - ``abandon_published_order``
     - ``declare_hold_publish``'s stalled drain with an abandon time of
       12,000 cycles. Both lines lose frame 44 and A sends frame 45, so the
       hold deadline of frame 44 falls due during the drain, at least 256
       cycles ahead of the abandon deadline of frame 20, which the test
       checks from the headers. The output stays stalled past both. The gap
       records must leave in the order their deadlines fell due: hold
       expiry for frames 20 and 44, then the abandoned-gap records of
       frames 20 and 44
   * - ``declare_give_back``
     - ``declare_quota``'s first crossing with a hold time of 6,000 cycles,
       where A's crossing store has a first message that runs past its
       payload and B sends no copy of it or of the frame behind it. With the
       drain stalled, A alone loses the next frame and stores up to the next
       crossing, and B's copy of that frame must count as late. The output
       is then released, and the broken packet's error record (length past
       end) must leave after that crossing and 256 cycles or more before the
       gap's hold deadline. Its units and the one frame queued behind it are
       given back in front of the declared gap, so the waiting declaration
       then names the given-back gap. The test reads "the oldest gap that
       has held data behind it" as any held data behind it, as the
       reference model does. After the declared gap's abandon deadline the
       rest is sent. The records must hold the error record, gap records of
       cause quota for frame 20 and for the given-back units, and a gap
       record of cause abandon for the frame A alone lost, which sends
       exactly one request at its own hold deadline. Every other delivered
       message must leave once and in order
   * - ``declare_table_disable``
     - The first part of ``declare_table_full``. While the table-full
       declaration still waits for the stalled drain, feed 0 is disabled
       and the record output released. ``FLUSHING`` must clear, ``HELD``
       must read 0, and the store's free and held blocks must add up to its
       size, so the held run behind the declared gap must go back too
   * - ``declare_table_after_hold``
     - ``declare_hold_publish``'s stalled drain under publish-through.
       Both lines lose frame 44, and the output stays stalled past its hold
       deadline, whose publication then waits for the drain. A then sends
       32 frames losing every other one, so the table fills and a table-full
       declaration falls due after the publication. The records must match
       the model, which publishes frame 44's gap with a hold expiry record
       and then gives it an abandoned-gap record
   * - ``table_give_back``
     - Publish-through with the ``le32`` format, a hold of 1,500 and an
       abandon time of 20,000 cycles, and no recovery answers. Both lines
       lose fifteen single packets and then packets 32 to 34, so the feed
       has 16 published gaps, which ``STATE`` and the gap records must
       show. A's late copy of packet 34 then has a length past the end at
       its third message, so this out-of-order emit releases two units and
       gives three back while the table is full. Its error record must be
       followed, before any other inserted record of the feed, by an
       abandoned-gap record of cause gap table full for exactly those three
       units. No later request may name them, B's good copy of packet 34
       must count as late, B's copies of 32 and 33 must fill the rest of the
       gap out of order, and the gaps counter must equal the 32 gap and
       abandoned-gap records
   * - ``split_give_back``
     - The first counterexample of the message model at the top level.
       Publish-through with the ``le32`` format, one message a packet, a
       hold of 1,500 and an abandon time of 20,000 cycles, and no recovery
       answers. Both lines lose fourteen single units and then units 130 to
       132, so 15 gaps are published, which ``STATE`` and the gap records
       must show. The test then returns unit 131 through the recovery input
       with a first message that runs past the payload. The unit splits its
       gap into the 16th table entry and ends short before releasing
       anything, so its error record must be followed at once by an
       abandoned-gap record of cause gap table full for unit 131 alone. No
       later request may name it, B's good copy of it must count as late,
       B's copies of 130 and 132 must fill the two halves out of order, and
       the gaps counter must equal the 30 gap and abandoned-gap records
   * - ``session_copy_trim``
     - The second counterexample of the message model at the top level.
       Stall policy with the ``le32`` format, two messages a packet, a hold
       of 3,000 cycles and no recovery answers. Both lines lose old units 3
       and 4, and A's first packet of the new session starts the change.
       B's copy of it covers new units 1 to 4, so it must be trimmed to 3
       and 4 and stored, and A's next packet, which holds only 3 and 4, must
       be a duplicate. While the change is pending, ``HELD`` must equal the
       blocks of the two old packets behind the loss, A's first new packet
       and B's longer copy, line A must count one duplicate and line B
       three. The feed's records must then be old units 1 and 2, a gap
       record of cause session change for 3 and 4, old units 5 to 8, the
       session record from session 7 to 9, and new units 1 to 10 once each,
       3 and 4 from B
   * - ``table_give_back_behind``
     - The variant of the first counterexample with a second out-of-order
       emit. ``table_give_back`` with packet 34 carrying 43 messages. A's
       late copy of it breaks at its last message, and B's copy of packet
       32 completes while A's copy still arrives, so it is decided right
       behind it and is discarded when A's copy ends short. With the table
       full, the error record must be followed by two abandoned-gap records
       of cause gap table full, first for A's last unit and then for the
       five units of B's copy. B's later copies of 34 and 32 must count as
       late, its copy of 33 must fill the rest of the gap out of order, and
       33 gap and abandoned-gap records must leave. The test relies on A's
       copy taking longer to frame its 43 messages than B's copy takes to
       be decided, and says so when B's copy is emitted instead
   * - ``table_give_back_requested``
     - Stall policy with the ``le32`` format, ``FIRST_SEEN`` set, a hold of
       1,500 and an abandon time of 9,000 cycles, and no recovery answers.
       Line A sends units 100 to 109, then 114 and 115, then two units every
       60 cycles with two missing between packets, so the feed has the gap
       110 to 113 and fifteen gaps of two. ``STATE`` must show 16 open gaps
       and 16 requests must have left before line B fills 110 and 111 with a
       packet whose second message has a zero length. Unit 110 must leave
       once, and the error record must give back 111 alone. Unit 111 joins
       the requested gap behind it, so exactly one request for 111 to 113
       must leave, and within 500 cycles of the packet's last beat, well
       before the hold time of a fresh gap. The next inserted record must
       be a gap record of cause abandon for 111 to 113
   * - ``quota_request``
     - Publish-through with the le32 format, ``FIRST_SEEN`` set, a hold of
       4,000 and an abandon time of 9,000 cycles, ``QUOTA`` 60,
       ``HIGH_WATER`` 20 and no recovery answers. Line A alone sends units
       100 and 101, loses 102 and 103, and then sends twelve packets of six
       units from 104 on, one every 100 cycles. The store decision that
       brings the held blocks within ``HIGH_WATER`` of the quota must be
       followed by one gap record of cause quota for 102 and 103, and every
       held unit must leave before the hold deadline. The one recovery
       request for 102 and 103 must be valid on ``m_req`` no earlier than
       ``HOLD`` cycles after the last beat of the packet that opened the gap,
       and no later than 128 cycles after that. The abandoned-gap record must
       follow the abandon deadline within the same slack and 40 cycles
   * - ``quota_request_recovered``
     - ``quota_request`` with the server answering the request after 300
       cycles. Units 102 and 103 must leave in order after the drained run,
       from the recovery input with the recovered and out-of-order flags. No
       abandoned-gap record may follow, and the feed's recovered counter must
       read 1
   * - ``step_limit``
     - The le32 format with programs that never reach end, 48 packets of six
       messages on line A, 600 cycles apart. While they run, ``STEP_LIMIT``
       is written over and over with 1 to 20, 64, 20 down to 1 and 64. A
       message that runs while the limit changes may end under the old or the
       new value, and both give the same record, so every message must leave
       exactly one error record of cause step limit and no other record may
       leave. ``STEP_LIMIT`` must then read 64, and the feed's errors counter
       must count every message
   * - ``reset_pulse``
     - The bin64 pair case on feeds 0 and 1 (feed 0 in the small build).
       Once 40 records have left, ``m_rec_tready`` stays low until packets
       wait in the line FIFOs (more admitted on the lines than counted on the
       feeds) and a record waits at the output. ``rst_n`` then goes low for
       exactly one clock edge, first falling and rising right after clock
       edges, and in a second round in the low half of the cycle. A read of
       ``STEP_LIMIT``, a write of ``HOLD`` and the prefix beat of a recovered
       packet for feed 0 must be accepted in the first cycle after each
       reset. For 200 cycles no record or request may be valid, and every
       register must read its reset value. Every counter must read zero,
       apart from one dropped or malformed count on each line whose frame
       the reset cut and one packet on the recovery input, which the
       disabled feed drops. The whole case then runs and must match the
       model record for record. No checker assertion may fire
   * - ``pause_first``
     - Feed 0 with a 20-byte header (session at 0, a 64-bit big-endian
       sequence at 4 and a 32-bit count at 12), per-message numbering, the
       stall policy and ``FIRST_SEEN``, one ``bin64`` add a packet. Line 0's
       frames have an 802.1Q tag and a 48-byte IPv4 header, so payload byte
       19 is in beat 11, and line 1's have an 802.1ad tag and no options, so
       it is in beat 8. As the first packets after the enable, line 0 sends
       unit 7000 with ``tvalid`` low for three cycles after beat 11, and
       line 1 sends 7001 from four cycles after line 0's first beat, so its
       header completes one cycle after line 0's. Each unit follows on the
       other line 60 cycles later. The records must be 7000 from line 0 and
       7001 from line 1, each with the ingress time of that copy. The feed
       is then disabled and enabled again, and both lines send unit 7002 in
       the same timing, and then 7003 with the feed running. Each record must
       come from line 0. The test checks every header cycle at the ports.
       Every trial of the ``pause_`` tests starts once the ports have been
       quiet for 300 cycles and puts at most two packets on any source, to
       keep each source's verdict queue below four entries. With
       ``+assertions_off`` the ``pause_`` tests run with the checker
       assertions off and fail for that reason alone, so that you can see
       the records behind a failing checker
   * - ``pause_sweep``
     - The ``pause_first`` feed. One unit a trial on both lines, the leading
       line pausing 1 to 20 cycles right after its header beat and the
       other line's header completing 0 to 3 cycles after the leading one.
       Each line leads with each frame shape in turn, so that payload byte 19
       falls at byte 5 of beat 11 and at byte 1 of beat 8 (320 trials). Every
       unit must leave once, from the copy whose header completed first, or
       from line 0 when both completed in the same cycle, with that copy's
       ingress time
   * - ``pause_recovered``
     - As ``pause_sweep``, with the other copy returned on the recovery
       input so that its last beat is taken 0 to 3 cycles after the line's
       header beat (320 trials). Every record must come from the line,
       without the recovered flag, and the recovered copy must count as a
       duplicate
   * - ``pause_trailer``
     - The ``pause_first`` feed. The leading line sends a kept frame whose
       UDP datagram ends 100, 250 or 400 bytes before its IPv4 payload,
       with a payload of 12 bytes, no payload, or a bare header with a count
       of zero, so that the datagram's last byte is in the beat that
       completes the header. The other line's copy of the next unit
       completes its header 0 to 3 cycles later, and the leading line sends
       its own copy after the kept frame (72 trials). Each unit must leave
       once from the other line, and the malformed and packets counters must
       agree with the model
   * - ``seq64_gap``
     - Feed 0 with the ``stopbit`` format (64-bit sequences, per-message
       numbering), the stall policy, a hold of 3,000 and an abandon time of
       6,000 cycles, ``FIRST_SEEN`` clear and no recovery answers. Line A
       sends units P0 to P0+9, loses P0+10 to P0+19, sends P0+20 to P0+29
       300 cycles later and five units from P0 + 2^32 + 12 another 400
       cycles later. Line B then sends P0+10 to P0+29. The records must be
       P0 to P0+29 once each (P0+10 to P0+19 from B), a gap record of cause
       abandon for the 2^32 - 18 units from P0+30, and the five far units.
       Exactly one request must name that gap, and one gap record must be
       counted
   * - ``seq64_far``
     - ``seq64_gap`` three times, each after a reset, with the far packet
       2^31 units past the first gap's end, 2^32 units before a unit of
       that gap, and 2^31 units before its start. The first gives the same
       outcome as ``seq64_gap`` for its own second gap. In the other two the
       far packet must count as a duplicate of line A, and no request and no
       gap record may follow
   * - ``seq64_boundary``
     - Feed 0 with the ``stopbit`` format, the stall policy, a hold of
       10,000 and an abandon time of 20,000 cycles, ``FIRST_SEEN`` clear and
       no recovery answers. ``FIRST_SEQ`` is P0 = 7 * 2^32 - 16 in the large
       build and 6 * 2^32 - 16 in the small one, so a 2^32 boundary lies at
       P0+16. Line A sends P0 to P0+9 and then P0+40 to P0+49, which opens a
       gap across the boundary. Line B then fills it with one packet at a
       time, each sent once the block is quiet: P0+12 to P0+13, P0+20 to
       P0+23, P0+14 to P0+17, P0+30 to P0+39, P0+10 to P0+11, P0+18 to
       P0+19 and P0+24 to P0+29. After each packet the open gaps and
       ``NEXT_SEQ`` must match the runs of units still missing. The last
       packet must end at least 128 cycles before the earliest hold
       deadline, and the test runs on past the abandon deadline. The records
       must be P0 to P0+49 once each and in order, P0+10 to P0+39 from line
       B and the rest from line A, with no gap record, no request and no
       duplicate, late copy or gap counted
   * - ``seq32_boundary``
     - ``seq64_boundary`` with the ``le32`` format and P0 = 2^32 - 16 in
       both builds, so the extended units cross from high word 0 to high
       word 1. The outcome must be the same
   * - ``seq64_span``
     - The ``seq64_boundary`` feed in three parts, each after a reset with
       ``FIRST_SEQ`` at its own P0, every packet sent once the block is
       quiet. In the first part P0 = H * 2^32 - 16 (H is 7 in the large
       build and 6 in the small one). Line A sends P0 to P0+9, P0+10 to
       P0+16, which ends one unit past the boundary, and P0+20 to P0+29.
       Line B then sends P0+14 to P0+19, of which only P0+17 to P0+19 are
       useful. The records must be P0 to P0+29 once each and in order,
       P0+17 to P0+19 from line B, with no gap record, no request and no
       duplicate counted, because line B's packet holds useful units. In
       the second part line A sends P0 to P0+9 and one unit at
       F = P0 + 8 + 2^63 (P0 is 0x300000100 in the large build and
       0xF000000000000100 in the small one), and line B sends P0+8 to
       P0+11, so the gap's end lies exactly 2^63 units after line B's
       first unit. The records must be P0 to P0+9, P0+10 and P0+11 from
       line B, one gap record for P0+12 to F and then F, and one request
       must name the gap. In the third part P0 = H * 2^32 + 0x1000. Line A
       sends P0 to P0+9 and five units from (H + 2) * 2^32 + 2, which opens
       a gap of more than 2^32 units, and line B sends eight units from
       (H + 1) * 2^32 - 4. The open gaps must then read 2 with
       ``NEXT_SEQ`` at P0+10. After the abandon deadline the records must
       be P0 to P0+9, a gap record up to line B's piece, the piece, a gap
       record for the rest and the five far units. Exactly one request
       must name each gap, in either order, and two gap records must be
       counted. The second part does not run last, because the end checks
       of the last epoch cannot measure a distance of 2^63 units. After
       every step the open gaps, ``NEXT_SEQ`` and direct mode must match
       the units worked out, and no duplicate or late copy may be counted
       beyond those named
   * - ``seq64_half``
     - The feed of ``seq64_span`` with P0 as in its second part, then its
       first part after a reset. M = P0+10 + 2^63 is the first unit that
       precedes P0+10. Line A sends P0 to P0+9 and five units from F = M-2,
       and line B sends the same five units right after. Line A's packet
       must be stored with the run F and F+1, and F+2 to F+4 dropped, so a
       gap opens from P0+10 and ``STATE`` reads 0x100. Line B's copy has no
       useful unit, because F and F+1 are held and the rest precede P0+10
       in no gap, so it is a duplicate of line B. The request of the gap
       (P0+10, 2^63 - 2 units) must leave after its hold deadline and before
       its abandon deadline, and its gap record after the abandon deadline,
       followed by F and F+1 from line A and ``NEXT_SEQ`` at F+2. Line B
       then sends the five units again, and F+2 to F+4, which now follow
       ``P``, must be emitted from line B with ``NEXT_SEQ`` at F+5. Line A's
       packet and line B's second copy hold useful units, so the counters
       must read one duplicate of line B and of the feed, no late copy and
       one gap record
   * - ``seq64_half_one``
     - As ``seq64_half``, with line A's second packet four units from M-1.
       Only M-1 is useful, so it must be stored behind a gap of 2^63 - 1
       units from P0+10 (``STATE`` 0x100), requested and given up at its
       deadlines, and followed by the record of M-1 with ``NEXT_SEQ`` at M.
       No duplicate may be counted. The first part of ``seq64_span`` follows
       after a reset
   * - ``seq64_half_far``
     - As ``seq64_half``, with line A sending five units from M and then
       five from M+5. Neither packet holds a useful unit, so each must be a
       duplicate of line A, ``STATE`` must stay 0x1 with ``NEXT_SEQ`` at
       P0+10, and no request or record may follow. Line A then sends P0+10
       to P0+14, which must be emitted in order
   * - ``seq64_half_gap``
     - As ``seq64_half_far``, but line A first sends P0+20 to P0+29, so a
       gap from P0+10 is open and ``STATE`` reads 0x100. Both far packets
       follow P0+29, but they precede ``P`` and lie in no gap, so each must
       be a duplicate of line A with ``STATE`` unchanged. Line A then sends
       five units from M-3, whose run M-3 to M-1 must be stored behind a
       second gap from P0+30 (``STATE`` 0x200). After the deadlines the
       records must be P0 to P0+9, a gap record for P0+10 to P0+19, P0+20 to
       P0+29, a gap record for P0+30 to M-4 and M-3 to M-1, each gap
       requested once in that order, with two duplicates and two gap records
       counted. The first part of ``seq64_span`` follows after a reset
   * - ``seq64_half_moved``
     - As ``seq64_half``, but line B sends P0+8 to P0+11 before its copy of
       the five far units, so P0+10 and P0+11 are emitted from line B and
       ``P`` moves to P0+12. Line B's copy must then be stored with the run
       F+2 and F+3, which follow P0+12, while F+4 lies 2^63 units past it
       and is dropped, so no duplicate is counted and ``STATE`` reads 0x100.
       After the deadlines the records must be P0 to P0+11, a gap record for
       P0+12 to F-1, F and F+1 from line A and F+2 and F+3 from line B, with
       ``NEXT_SEQ`` at F+4 and one request naming the gap. The first part of
       ``seq64_span`` follows after a reset
   * - ``seq64_half_publish``
     - ``seq64_half`` under the publish-through policy, with line B's first
       packet P0+10 to P0+14 instead of the early copy. At the hold deadline
       the gap from P0+10 is requested (2^63 - 2 units) and published with
       a gap record of cause hold expiry, F and F+1 drain and ``NEXT_SEQ``
       must read F+2, so the gap's start lies 2^63 units behind ``P``. Line
       B's packet, sent before the abandon deadline, lies in the published
       gap and must be emitted with the out-of-order flag. At the abandon
       deadline an abandoned-gap record must name P0+15 to F-1, and line
       B's copy of the far packet must then give F+2 to F+4 in order. No
       duplicate or late copy may be counted, and two gap records must be.
       The first part of ``seq64_span`` follows after a reset
   * - ``seq64_half_inflight``
     - The feed of ``seq64_half``. Line A sends P0 to P0+9 and P0+20 to
       P0+29, so a gap from P0+10 to P0+19 is open. Line B then fills the
       gap with 3,000 idle cycles before its last beat, and while that fill
       is in flight line A sends five units from P0+10 + 2^63. Measured
       from the gap's start, which ``P`` keeps until the fill ends, these
       units precede ``P`` and lie in no gap, so line A must count one
       duplicate before the fill ends. The open gaps must then read 0 with
       ``NEXT_SEQ`` at P0+30, also after the time of every deadline a
       stored far packet would have. The records must be P0 to P0+29 from
       their lines, with no request and no gap record. The first part of
       ``seq64_span`` follows after a reset
   * - ``session_first_seq``
     - Feed 0 with the ``le32`` format, ``FIRST_SEQ`` 100 and
       ``FIRST_SEEN`` clear, ``HOLD`` 500 and ``ABANDON`` 900, the stall
       policy and no recovery answers. Every packet goes to A and 28
       cycles later to B. Session 0x51 sends 100 to 103, then three units
       after a jump of 2^30 and three more after a jump of 1.5 * 2^30, so
       that their gaps are given up by gap records and ``NEXT_SEQ`` reads
       2,684,354,670. Session 0x52 then sends 100 to 102 and the rest up to
       135, a packet every 200 cycles. The test runs 49 trials, each after
       its own reset, and starts A's first packet of the new session at
       each cycle from 12 cycles before the abandon deadline of the old
       session's last gap to 36 cycles after it. In every trial the records
       must be the old session's units from A with the two gap records, the
       session record (old 0x51, new 0x52) and then A's 100 to 135 in
       order. The two gaps must have sent one request each and nothing else
       may be requested. At the end of each trial the open gaps must read 0
       and ``NEXT_SEQ`` 136, line B must count 15 duplicates and line A
       none, and the feed no late copy and two gap records
   * - ``abandon_after_request``
     - The bin64 pair case of 40 packets on feeds 0 and 1 (feed 0 in the
       small build), under the stall policy with a hold of 2,500 and an
       abandon time of 3,000 cycles and no recovery answers. Both lines of
       feed 0 lose frames 3, 7 and so on up to 31 of the case, and those of
       feed 1 frames 5 to 33 in the same steps, so each feed has eight gaps
       of one unit. ``m_req_tready`` is low from the start until 3,000 cycles after
       the last abandon deadline, and the lines must have finished 128
       cycles before the first one. Each feed must send one request for each
       gap, in the order of the units. A gap record (cause abandon) must
       follow the gap's own request, and at its acceptance at ``m_rec`` the
       feed's request k must have been able to enter the queue, so at least
       k - 5 of the feed's requests must have left. That counts the four
       queue entries and the one request that can wait at ``m_req``.
       Once ``m_req_tready`` is high, each request must be valid within 64
       cycles of the latest of the rise, the departure of the request before
       it and its own hold deadline. Each gap record must be valid no earlier
       than its abandon deadline and within 104 cycles of the latest of that
       deadline, the first beat of its own request and the acceptance of the
       feed's record before it. Records, requests and counters must agree
       with the model

Random formats
--------------

``dv/tests/cases/gen_random.py`` draws one wire format for each case, writes
its microcode in the text form of the team formats and builds the case's two
line pcaps with scapy. The runner starts it with seed 31337 while the
testbenches build. It writes 200 cases for the small build and 40 for the
large one, where case ``n`` uses feed ``n mod 4``, into ``cases/<build>/random`` of the runner's output folder, one
program and two pcaps per case, and ``cases.txt`` with the match entries and
one line per case. That line holds the case's own seed, its feed, protocol
slot and register values, and a short summary of the format, such as
``per-packet session 32be@2 sequence 64le@6 count 32be@16 hdr 24 len 1le@2
adj 3 type@4 types s7,s5``. The output depends only on the seed.

.. list-table:: What the generator draws for each case
   :header-rows: 1

   * - Part
     - Range
   * - Application header
     - Session ID (32 or 64 bits, or absent), sequence and count (32 or 64
       bits each), each at its own offset and in its own byte order, with
       ``HDR_LEN`` up to 48
   * - Numbering and start
     - Per-packet numbering in 30% of the formats. ``FIRST_SEQ`` is 1, a random
       40-bit unit or a unit just below a multiple of ``2^32``, and
       ``FIRST_SEEN`` is set in 20% of the cases
   * - Length field
     - Fixed length in 15% of the formats, otherwise a 1-, 2- or 4-byte field at
       message byte 0 to 2 in either byte order, with ``LEN_ADJUST`` from -8 to
       8. The minimum message length is at or below the shortest message
   * - Message types
     - 1 to 5 types with random type bytes at a type offset of 0 to 7, each
       with its jump table entry and an action code
   * - Binary fields
     - Integers of 1 to 8 bytes in either byte order, signed or not, read by
       extract slots. Binary prices of 1 to 8 bytes through the converter with
       0 to 18 decimals. Fixed-width ASCII decimals of 1 to 20 characters.
       ASCII decimals ended by a delimiter and stop-bit varints of up to 9
       bytes, both of variable length and stepped over with the
       converted-length advance
   * - Stop-bit fields
     - Integers of 1 to 9 bytes read in field mode by extract slots or by the
       varint converter with 0 to 18 decimals, and ASCII decimals of up to 18
       digits converted in field mode
   * - Mixed layouts
     - In 20% of the binary types the layout ends in 1 to 3 stop-bit fields,
       and in 30% of the stop-bit types it starts with 1 or 2 binary integers
   * - Branches
     - In 40% of the types that have a selector (a byte or a stop-bit field),
       a branch (equal, not equal, less than, greater or equal) whose two paths
       write other body bytes and either end apart or meet through a jump
   * - Body destinations
     - Random, overlapping and partly past body byte 39, with 8% of the slots
       writing nothing
   * - Faults
     - Unknown types (2% of the messages), messages cut short but not below the
       minimum length (3%), malformed ASCII (4% of the ASCII fields), values
       that saturate, a ``STEP_LIMIT`` of 3 to 10 for 10% of the groups, and empty
       packets (count 0) for 4% of the packets after the first

Each case sends 4 to 12 packets of up to 10 messages on both lines of its
feed, B 150 to 600 cycles behind A. A packet other than the first and the
last is lost on A alone in 8% of the packets and on B alone in another 8%, so
every unit arrives on at least one line and no gap record is due. A's
copy of 5% of the packets that both lines carry, the first excepted, ends
with the frame-error flag. The packets after it are held back until 300
cycles after that frame has ended, because the block may act on the end of
an emitted packet up to 64 cycles late and the next decision must not race
it.
``m_rec_tready`` is high in every cycle for 75% of the cases and in 50% to
90% of the cycles for the others, and cases that run together take the
lowest of their values.

``random_formats`` runs every case of its build in one simulation and
reconfigures the block through AXI4-Lite between cases. In the large build
four consecutive cases run at once, on feeds 0 to 3 with a protocol slot
each, and they share one ``STEP_LIMIT``. For each group the test disables
the feeds of the last group and writes ``STEP_LIMIT``. For each case it
loads the program into the shadow bank of the case's slot and swaps it in,
writes the feed registers, enables the feed and sends the pcaps. A jump table bank is cleared in full
the first time it is used, because RAM contents are not reset. Once the
output has been quiet for 400 cycles, the test reads the counters of both
lines and of the feed, ``NEXT_SEQ``, ``STATE``, ``HELD`` and ``STORE_FREE``.
One model instance follows the whole run, and after each case it is given
every reset, register access and frame logged since the previous case. If
the model still has a gap open, the test runs on until its deadlines have
passed.

A case agrees with the model when every record of every feed matches in
order, the recovery requests match, and every write response and every
read that the model can predict match. A case for which the model expects
no record counts as a miss, because it tests nothing. A register difference counts
against the case whose feed, lines or slot the address belongs to, and
against every case of the group otherwise. After a miss the block is reset
and its match table written again, so that the next group starts clean in
the block and in the model. The test prints the agreement rate of its
build, the records compared, the cycles and the wall time, and then one line
for each miss with the case number, its seed, the format summary and the
first disagreeing record as expected and as seen. It fails when fewer than
95% of the cases agree or when a case could not run. The invariant,
tshark and latency checks of the other tests are not run here. To debug
one case, run the test by hand with ``+case=N`` added, and it runs case
``N`` alone.

.. list-table:: Agreement of the random formats, measured by ``make test-top`` with ``TESTS`` naming ``random_formats``
   :header-rows: 1

   * - Build
     - Cases
     - Agreeing
     - Rate
     - Records compared
     - Wall time
   * - Small
     - 200
     - 200
     - 100.0%
     - 5,623
     - 223 s
   * - Large
     - 40
     - 40
     - 100.0%
     - 955
     - 224 s

The wall times were taken on a shared 8-core machine at a load average of
about 35. All misses but one are per-packet formats whose traffic holds an
empty packet (count 0). The block answers that packet with a
count-mismatch error record and gives its unit back, where the
specification wants no record. In the other miss, A's copy of a packet was
ahead of ``P`` when its header completed and ended with the frame-error
flag, and B's header for the missing unit in front of it completed before
A's last byte. The block emitted A's copy with a frame error record, where
the model decides A's copy first, drops it as a stored packet with a frame
error and emits B's copy. The
small build falls short of the target, and its test is on the known-issue
list. Of the message records the model
expected, about 15% carry the field-error flag, from the drawn faults and from
values that saturate.

Measured targets
----------------

The figures below were printed by the tests named, run by ``make test`` on
the seeds in ``tests.list``. A target stays as the requirements give it, and
a test that misses it is listed in ``dv/tests/known_issues.txt``.

The engine busy fraction is derived from what the ports show. The model's
engine runs every message with the microcode loaded in the block, and the
microwords it executes are summed at one microword a cycle, as the
specification gives. The sum is divided by the number of engines times the
cycles from the first accepted line beat to the last record. Engine stalls
and any bubbles inside the block are not visible, so the real occupancy can
be higher.

The requirements ask for every message of every feed at line rate on both
lines with no drop, and for each record to be valid at most 40 cycles after
the last byte of its message.

.. list-table:: Full-rate figures (``full_rate``, ``make test``)
   :header-rows: 1

   * - Figure
     - Large build
     - Small build
   * - Message records per cycle
     - 0.859
     - 0.086
   * - Engine busy fraction
     - 0.349
     - 0.171
   * - Microwords per message
     - 1.25 (``bin64``, ``le32``), 2.00 (``stopbit``)
     - 2.00 (``stopbit``)
   * - Worst latency, cycles
     - 35
     - 28
   * - Mean latency, cycles
     - 25.2
     - 25.1
   * - Overruns, dropped and malformed counts
     - 0
     - 0

.. list-table:: Skew, loss and envelope results (``make test``)
   :header-rows: 1

   * - Test
     - Large build
     - Small build
   * - ``skew_loss_none``
     - Passes
     - Passes
   * - ``skew_loss_half``
     - Passes
     - Passes
   * - ``skew_loss_edge``
     - Passes
     - Passes
   * - ``store_envelope``
     - Passes, 22 quota gap records and 22 late copies
     - Passes, 6 quota gap records and 6 late copies
   * - ``output_stall_drop``
     - Passes, every record agrees with the model
     - Passes, 66 frames without FIFO room, 5 on both lines

The random loss sweep runs ``loss_random`` on seeds 1 to 40 in both builds.
Every seed is a line of ``tests.list`` (large seed 6 on two lines), so
``make test`` runs the whole sweep and a seed that passed must keep passing.
Every run is compared record for record, request for request and counter for
counter with the model, as described under Test cases. The table gives the
result of ``make test`` on the current revision.

Large seeds 42, 46, 53, 54 and 59 are lines of ``tests.list`` as well.
Seeds 46, 54 and 59 pass, and seeds 42 and 53 are on the known-issue list,
where their remaining differences are described.

.. list-table:: Random loss sweep, seeds 1 to 40
   :header-rows: 1

   * - Build
     - Pass
     - Fail
     - Failing seeds
   * - Large
     - 39
     - 1
     - 4
   * - Small
     - 40
     - 0
     -

Large seed 4 is on the known-issue list. One copy of line 5 on feed 2 is
counted late by the block where the model counts it as a duplicate, around a
session end, and the cause is not placed. Seeds 3 and 10, and the seeds that
failed on earlier revisions, pass: the model now takes the block's order
where the specification leaves it free (a fill's end against a decision, a
packet behind a source with four verdicts not carried out, a deadline
around a late decision or a waiting quota declaration), and a recovered
packet's session change now opens the new session at its own first unit.

Where the specification leaves a choice to the block that the ports do not
show, the model takes the block's choice from its records and requests and
checks that the choice lies within the specification's bound. This covers
the order of two copies of one unit while the older one may be deferred or
wait for room in its source's verdict queue, the cycle within a deadline's
window at which a gap record is placed against decisions, the moment a short
end or a gap fill's end reaches the tracker, the store decision at which
drained blocks cross the quota mark, and the stall policy's abandon deadline
behind a request queue that ``m_req_tready`` keeps full. The model README gives each
rule and its bound. Outside these windows the model keeps its own order, so
a block order that no rule allows still fails.

The held-mode corner tests below were run with ``dv/run_tests.sh`` on their
lines of ``tests.list``, together with ``reset_session``, ``reset_held`` and
``ooo_framing``, which pass. The rest of ``make test`` was not run with them.

.. list-table:: Held-mode corner results
   :header-rows: 1

   * - Test
     - Large build
     - Small build
   * - ``recovery_full``
     - Passes. The third packet of the burst waited 4,412 cycles at its
       prefix beat behind the stalled output, the two before it were taken
       whole and reached the tracker within the decision bound, and the
       burst was taken 1,036 cycles after the output ran again
     - Passes, with a wait of 4,494 cycles at the same beat and the burst
       taken 1,119 cycles after the output ran again
   * - ``catch_up_share``
     - Passes. Feed 0 stored 240 to 264 blocks behind each loss, and in the
       4,000 cycles after each fill the output was 0.97 to 0.99 busy with
       feed 0 taking 0.28 to 0.29 of it. No frame was dropped
     - Not built for the small build
   * - ``table_give_back``, ``split_give_back``, ``table_give_back_behind``
     - Pass
     - Pass
   * - ``reset_session_held``, ``session_copy_trim``
     - Pass
     - Pass
   * - ``table_give_back_requested``
     - Passes. The request for 111 to 113 leaves 33 cycles after the fill's
       last beat, and the joined gap is given up at its abandon deadline
       after it
     - As in the large build
   * - ``lag_drain``
     - Passes with no drop. The held run drained from cycle 4,842 to 6,438,
       and B's fill completed its header at 5,100, was stored, and its
       records left from 6,439, right behind the run
     - Passes with no drop. The fill's records left 1,159 cycles after its
       header
   * - ``lag_drain_loss``
     - Passes with no drop. B's copy of frame 241 began at cycle 6,115,
       while the stored fill waited to drain, and was admitted, so all
       1,078 delivered messages leave once and in order with the one gap
       record of the frame lost on both lines
     - Not run in the small build, whose line FIFO covers the longest
       wait that its quota allows
   * - ``skew_drain_stall``
     - Passes with no drop on any line. In both episodes B's copies of the
       frames that A alone lost were admitted while the held run drained
       (the first fill's header at cycle 6,780, the run gone by 8,447).
       Feed 0's 2,147 delivered messages leave once and in order, and its 3
       units lost on both lines get the 2 gap records. ``tests.list`` also
       runs seed 4, which passes in the same way
     - Passes with no drop
   * - ``skew_drain_publish``
     - Passes with no drop on any line. B's copies of frames 201, 209 and
       217 were admitted during the first drain, and feed 0's 1,750
       delivered messages leave once and in order
     - Passes with no drop
   * - ``quota_drain_declare``
     - Passes. On seed 102 no line drops a frame, feed 0's 2,263 delivered
       messages leave once and in order, its 3 units lost on both lines get
       their gap records, and 1 unit that only B delivered is given up for
       the quota, as the declaration that fell due before B's copy requires.
       Seeds 1 and 2 pass in the same way
     - Not run
   * - ``declare_quota``
     - Passes. ``HELD`` rises by every frame stored during the stall, B's
       copy of frame 101 is counted as late, and no line drops a frame
     - Passes in the same way
   * - ``declare_table_full``
     - Passes with no drop. ``HELD`` rose by the 32 blocks of the 17 frames
       behind the gaps and by the 38 blocks of A's next 20 frames while the
       drain was held still, the block sent the 17 requests that the model
       sends, and the 482 records agree with the model
     - Passes in the same way (32 and 39 blocks, 481 records). On a scratch
       copy whose tracker did not count the parked range as abandoned, B's
       copy of frame 44 was counted as a duplicate and the test failed on
       the late counters
   * - ``declare_table_disable``
     - Passes. ``HELD`` read 74 blocks before the disable and 0 after the
       flush, and the store's held and free blocks add up to 4,096
     - Passes, with 97 blocks before the disable and 512 in the store. On a
       scratch copy whose flush left out the run behind the parked gap,
       ``FLUSHING`` did not clear and the test failed
   * - ``declare_abandon``, ``declare_hold_publish``, ``declare_session``
     - Pass. They passed before the declarations stopped holding back
       stores too, so they do not show that change
     - Pass
   * - ``quota_drain_declare_pub``
     - Fails, on the known-issue list. B's copy of frame 462 was admitted
       at cycle 12,211, and the gap record of cause quota that publishes
       its gap left at cycle 15,663, when the second drain had ended.
       Meanwhile line 1 dropped 113 frames and line 0 dropped 112 from
       cycle 12,970, and 327 messages that a line delivered were never
       emitted. Given the dropped frames, the model agrees with all 8,868
       records, and the fill's record carries the out-of-order flag
     - Not run
   * - ``quota_drain_fill_pub``
     - Fails, on the known-issue list. A alone lost frame 452 (units 1,844
       and 1,845) from cycle 12,001, 62 cycles before the gap record of
       frame 100's gap left. B's copy completed its header at cycle 12,108,
       and the gap record of cause quota that publishes its gap left at
       cycle 15,500, when the drain had ended. Meanwhile lines 0 and 1
       dropped 111 and 112 frames from cycle 12,814, and 318 messages that
       a line delivered (units 1,941 to 2,258) were never emitted. Given the
       dropped frames, the model agrees with all 10,327 records, and the
       fill's records carry the out-of-order flag
     - Not run
   * - ``short_end_zero_error``
     - Passes. S was emitted in cut-through (first record at cycle 867,
       last beat at 1,007). Its record of 9,004, its zero length record of
       9,005 giving back 11 units and the frame error record naming 9,004
       as released leave in turn, B's copies of 9,005 to 9,015 follow, no
       line drops a frame, and the model agrees with all 26 records
     - Passes, with S's first record at cycle 1,223 and its last beat at
       1,601
   * - ``session_first_seq``
     - Fails, on the known-issue list. Trials 12, 13 and 32 cycles after
       the deadline, whose A packet began 22, 21 and 2 cycles before the
       old session's last gap record left, took A's packet as units
       2^32 + 100 to 2^32 + 102. B's copy gave 100 to 102, requests for 109
       onwards and a gap record from 115 of 4,294,967,281 units followed,
       and ``NEXT_SEQ`` did not read 136. The other 46 trials pass
     - Passes. A's packet began from 58 to 10 cycles before the last gap
       record left. In an earlier run of 73 trials, up to 14 cycles after
       that record, and in one with a first packet of three 16-byte
       messages, every trial passed as well
   * - ``declare_pub_hold``
     - Fails, on the known-issue list. ``HELD`` rose from 7 to 9 blocks
       while the output was stalled, where 86 were due, and each line
       dropped 10 frames. The fill's records carried the out-of-order flag
       and followed the hold expiry record of frame 44
     - Fails in the same way, with ``HELD`` at 31 of 106 blocks
   * - ``declare_published_fill``
     - Fails in the same way as ``declare_pub_hold``
     - Fails in the same way, with ``HELD`` at 31 of 107 blocks
   * - ``declare_head_other``
     - Passes. ``HELD`` rose to 86 blocks with the fill and every frame of
       A, no line dropped a frame, and the fill's first record came right
       after the abandoned-gap record of frame 20
     - Passes in the same way, with 106 blocks
   * - ``declare_head_other_emit``, ``fill_emit_stalled``
     - Fail, on the known-issue list, in the same way. B's fill was sent
       while 7 blocks were held, fewer than ``DRAIN_THRESHOLD``, and
       ``HELD`` rose only to 13 blocks. A's frame 46 was decided first and
       waited for its last byte, so the fill was stored and closed the last
       unpublished gap. A's frame 48 was then an in-order packet decided
       before its last byte and was emitted behind the stalled drain, as
       the specification states, so line A stored nothing more and dropped
       7 frames. No declaration is due in ``fill_emit_stalled``, so the
       wait is not a declaration's
     - Pass. 28 blocks were held when the fill was sent, and ``HELD`` rose
       to 106 blocks with the fill stored, so these runs do not reach the
       emit behind the drain
   * - ``session_end_wait_dup``
     - Passes. Line B's copies of frames 10 and 43 count as late
     - Passes
   * - ``quota_two_crossings``
     - Passes. The second crossing (frame 125) declares frame 104's gap, and
       both of B's copies count as late
     - Passes, with the second crossing at frame 112
   * - ``abandon_published_order``
     - Passes. The gap record of frame 44 is record 86 and the
       abandoned-gap record of frame 20 is record 90
     - Passes, with records 83 and 87
   * - ``declare_give_back``
     - Passes. B's copy is late, the 3 given-back units get the quota
       record, and the gap of frame 101 keeps its request and abandon
       record. The model predicts the same records and request. It takes
       from the block only the store at which the drained blocks crossed
       ``HIGH_WATER``, which it learns from the quota record of the
       given-back units
     - Passes in the same way
   * - ``seq64_half_inflight``
     - Passes. The far packet is a duplicate of line A
     - Passes

Requirements and review findings
--------------------------------

.. list-table:: Coverage of requirements
   :header-rows: 1

   * - Requirement
     - Test
   * - Register map, counters and their latches
     - ``reg_map``, ``latch``, counter reads compared in ``malformed`` and ``first_cycle``
   * - Reset alone, in mid-traffic, and an access in the first cycle after it
     - ``reset_traffic``, ``reset_first_beat``, ``reset_empty``, ``reset_axil``,
       ``first_cycle``
   * - First copy wins on either line, duplicates dropped
     - ``in_order``, ``duplicates``, ``same_cycle``, and ``pause_first``,
       ``pause_sweep``, ``pause_recovered`` and ``pause_trailer`` for lines
       that pause after the header beat, and the ``short_end`` tests for a
       packet decided after a short packet's last record has left
   * - Trimming at message granularity
     - ``trim``
   * - 32-bit sequence wrap
     - ``wrap``, and ``seq32_boundary`` for a gap across the wrap
   * - 64-bit sequences compared serially with the gap table
     - ``seq64_gap``, ``seq64_far``, ``seq64_boundary`` for a gap
       across a 2^32 boundary, ``seq64_span`` and ``seq64_half`` for packets and
       gap ends across boundaries and 2^63 units apart
   * - Units 2^63 or more past ``P`` count as emitted
     - ``seq64_half``, ``seq64_half_one``, ``seq64_half_far``,
       ``seq64_half_gap``, ``seq64_half_moved``, ``seq64_half_publish`` and
       ``seq64_half_inflight``, with 64-bit sequences only. A 32-bit sequence is
       extended to within 2^31 units of ``P``, ``FIRST_SEQ`` or the old
       session's ``P``, and a packet covers fewer than 2^32 units, so no
       unit of a 32-bit feed comes near 2^63 units past the unit it is
       compared with
   * - Match table against tshark's decode, VLAN tags
     - Every traffic test except ``overload``, and ``match``
   * - IPv4 checksum and bad message counts
     - ``malformed``
   * - Bad input never hangs the block, and the decoder resynchronizes
     - ``malformed``, ``framing``, and ``short_end_zero_error`` for a zero
       length ahead of a frame error
   * - Record output backpressure
     - ``backpressure``, ``overload``, and ``output_stall_drop`` for packets
       dropped by a full line FIFO
   * - Latency of at most 40 cycles at light load, both builds
     - ``latency``
   * - Skew with independent 1% loss per line, no gap record
     - ``skew_loss_none``, ``skew_loss_half`` and ``skew_loss_edge`` on every
       feed at line rate, ``loss_skew``, ``frame_error_leading``,
       ``loss_random`` with random skew, loss and policy below line rate, and
       ``lag_drain_loss``, ``skew_drain_stall`` and ``skew_drain_publish``
       for a lagging line whose fills arrive during a long drain at line
       rate, and ``quota_drain_declare`` and ``quota_drain_declare_pub``
       for a quota declaration that falls due during such a drain under
       each policy, and ``quota_drain_fill_pub`` for a frame that A alone
       loses as that drain begins
   * - Gap requests, recovery and both policies
     - ``recovery_stall``, ``recovery_publish``, ``loss_random``,
       ``ooo_header_order``, ``recovered_tail_order``
   * - Tolerance of the hold and abandon deadlines
     - ``drain_deadline``, ``short_fills``
   * - A publish-through gap record behind units given back in front of a
       requested gap
     - ``publish_give_back_front`` in both builds
   * - A stall gap record held back behind its request while ``m_req_tready``
       is low
     - ``abandon_after_request`` in both builds
   * - Team formats within 3 microwords per 32-byte message
     - ``microcode``
   * - Latency at full load, four feeds on both lines
     - ``full_load_latency``
   * - Full-rate throughput of four feeds without drops
     - ``full_rate`` with mixed message sizes of all three formats, and
       ``full_load_latency`` with uniform 32-byte messages. Every record and
       counter is compared with the model, which admits every packet, so a
       drop fails
   * - Session change while packets are held
     - ``session_change``, and ``session_first_seq`` for a new session that
       starts from ``FIRST_SEQ`` more than 2^31 units behind the old ``P``
   * - A full feed quota forces early gap declaration
     - ``over_quota_stall``, and ``store_envelope`` on every feed at line
       rate. ``quota_drain_declare``, ``quota_drain_declare_pub`` and
       ``declare_quota`` cover a declaration that falls due during a long
       drain. A full shared store
       is not yet written
   * - A bank swap between two packets of a busy feed
     - ``bank_swap``, and ``engine_order`` with four engines and output backpressure
   * - Multi-engine ordering
     - ``engine_order``
   * - More than 16 open gaps under each policy
     - ``gap_table_stall``, ``gap_table_publish``
   * - Random formats from a generator, 95% agreement
     - ``random_formats``
   * - Copies of a held run that drains for a long time
     - ``drain_copies``, ``drain_copies_stall``, and ``defer_drain`` for a
       copy deferred behind a packet emitted behind the drain, and
       ``lag_drain`` and the ``wait_`` tests for fills stored during the
       drain
   * - Feed disable with packets held, gaps open and a drain under way
     - ``feed_disable`` in both builds
   * - Reset while the store holds data, in a drain, with a recovered packet
       half taken, with the record output stalled, with a recovery request
       waiting or partly sent, and while a disabled feed flushes
     - ``reset_held`` in both builds, and ``reset_session`` and
       ``reset_session_held`` for a reset while a session change is pending
   * - A drained packet or an out-of-order emit that ends short in a framing
       error
     - ``drained_framing``, ``drained_framing_packet``, ``ooo_framing`` in both
       builds
   * - A frame error on a packet to be stored or emitted out of order
     - ``held_frame_error_stall``, ``held_frame_error_publish`` in both builds
   * - Recovered packets of 2,048 bytes with the recovery FIFO full
     - ``recovery_full`` in both builds
   * - Catch-up of a feed whose share of the record output is small
     - ``catch_up_share``
   * - An out-of-order emit that ends short while the gap table is full
     - ``table_give_back``, ``table_give_back_behind`` with a second
       out-of-order emit discarded behind the first, and ``split_give_back``
       for a recovered unit that splits a published gap into the last table
       entry, in both builds
   * - An in-order fill that ends short in front of a requested gap while
       the gap table is full
     - ``table_give_back_requested`` in both builds
   * - The other line's copy of a pending session's units
     - ``reset_session_held``, and ``session_copy_trim`` for a copy that
       reaches beyond the held units, in both builds

.. list-table:: Coverage of design review findings
   :header-rows: 1

   * - Finding
     - Test
   * - Over-quota hang
     - ``over_quota_stall``
   * - Bad message count
     - ``malformed``
   * - Session change
     - ``session_change`` covers a change with an old-session packet missing on
       both lines, and ``session_high_water`` a new session reaching the
       high-water mark with a long hold time
   * - Frame error on the winning copy
     - ``frame_error_leading``
   * - One range per packet
     - ``two_ranges``
   * - Held mode under load
     - ``return_to_direct`` at light load. The same at full load is not yet written
   * - Engine speed for stop-bit formats
     - ``microcode`` counts the microwords, ``stopbit_pair`` runs one feed pair
       at line rate, and ``full_rate`` runs two stop-bit feeds beside ``bin64``
       and ``le32`` at full rate and prints the engine busy fraction
   * - Catch-up against other feeds
     - ``catch_up``
   * - Latency against the one-record output
     - ``latency`` at light load, ``full_load_latency`` with uniform 32-byte
       messages and ``full_rate`` with mixed sizes averaging 32 bytes
   * - Skew and gap envelope
     - ``loss_skew`` with 1,500 cycles of skew, ``skew_loss_edge`` just under
       the hold time and ``store_envelope`` just past the quota
   * - Deferred copy at the head of a line while a later packet is emitted
     - ``defer_head``
   * - One inserted-record queue per feed under output backpressure
     - ``inserted_backpressure`` runs gap, abandoned-gap and out-of-order
       records of four feeds against a stalled output. A burst of error
       records on one feed behind another feed's gap record is not yet written

Code coverage
-------------

``make test`` builds the unit and top-level testbenches with Verilator's
``--coverage-line --coverage-user`` (the runners do this when ``COVERAGE``
is set), and every test writes its own data file into the ``coverage``
folder beside its logs. ``make coverage`` runs ``make test`` and then
``dv/coverage/run.sh``, which merges the files with ``verilator_coverage``
and checks the figures below against 90% each, over the whole RTL. The
figures per unit (folder of ``rtl/``) are printed for you to target the
holes, and the annotated sources show the count of every point.

.. list-table:: What is counted
   :header-rows: 1

   * - Figure
     - Counted as
   * - Lines
     - The source lines that ``verilator_coverage`` gives a count in its lcov
       output, which are the lines of procedural blocks. Verilator puts no
       point on a continuous assignment, so those lines are not in the figure
   * - Branch arms
     - The points of ``if`` and ``else`` arms, ``else if`` arms, case items
       (``default`` included) and the arms of the conditional operator. The
       entry point of a block is not an arm

Only the ``.sv`` files under ``rtl/`` are counted, apart from the checkers in
``rtl/chk/``. A line or arm is reached when any instance in any build or
testbench reached it. Code that neither build elaborates has no point and is
not counted. ``dv/coverage/exclusions.txt`` gives the excluded lines of each
file with a reason and an anchor, a piece of text that the first excluded
line must still hold, so that an edit that moves the lines fails the check.
Only code that cannot run may be listed there, which
today means the constant functions that set localparams at elaboration
and two state-machine defaults that no state encoding reaches.

A figure or cover point that misses fails the target unless
``dv/coverage/known_issues.txt`` lists it with a reason. A missing data file
(from a test that crashed, timed out or did not run), a line of
``verilator_coverage`` output that the script cannot parse, or a failing
``verilator_coverage`` always fails it.

A test that a failed assertion stops writes its data file before it exits,
and it still fails in ``make test``. Verilator ends such a run with
``exit()`` from inside the model, past the testbench's destructor, so every
testbench registers an exit callback that writes the file, and the
top-level testbench writes its cover points there too. The cycle watchdog
of the engine testbench writes the file in the same way. A test killed by
the runner's wall-clock limit writes nothing.

Coverage adds to the cost of ``make test``. Built side by side on a shared
machine, the small top-level testbench took 875 s to build with coverage
against 694 s without, and ``full_rate`` on it took 19.1 s of CPU against
14.5 s. A second run of every suite for coverage alone would cost far more.

Cover points
------------

Every top-level test prints a ``cover:`` line counting what its records
reached (each record kind, each cause, each flag, recovery requests,
recovered packets and resets) and writes the same counts to the ``cover``
folder of the runner, which sums them over the run. Points that no record
shows are ``cover property`` statements in checker modules of their own in
``rtl/chk`` (``pfh_top_cover``, ``pfh_ingress_filter_cover``,
``pfh_seq_arb_cover``, ``pfh_seq_tracker_cover`` and
``pfh_csr_banks_cover``), bound like the other checkers and counted by
Verilator's user coverage. ``make coverage`` judges every point below over
the whole of ``make test``, and a point that nothing reached is a miss as a
figure is (see Code coverage). ``dv/coverage/cover_points.txt``
names the record counter or cover property behind each point. Verdicts and
the other filter outcomes are seen through the counters, which every traffic
test reads and compares with the model, but they are not cover points.

.. list-table:: Cover points
   :header-rows: 1

   * - Point
     - Counter or property
     - Meant to be reached by
   * - Record kinds message, gap and error
     - ``kind_message``, ``kind_gap``, ``kind_error``
     - Every traffic test, ``recovery_publish``, ``malformed``
   * - Record kind session, cause session
     - ``kind_session``, ``cause_5``
     - ``session_change``
   * - Record kind abandoned gap, cause abandon
     - ``kind_abandon``, ``cause_2``
     - ``gap_table_publish``, ``inserted_backpressure``
   * - Cause hold expiry
     - ``cause_1``
     - ``recovery_publish``
   * - Cause quota, the early gap declaration of a full feed quota
     - ``cause_3``
     - ``over_quota_stall``, ``store_envelope``. A full shared store is not
       yet written
   * - Cause count mismatch
     - ``cause_18``
     - ``malformed``
   * - Cause frame error, frame-error flag
     - ``cause_22``, ``flag_frame_error``
     - ``frame_error_leading``
   * - Causes length past end, zero length, oversize and unknown type
     - ``cause_16``, ``cause_17``, ``cause_19``, ``cause_20``
     - ``framing``
   * - Cause gap table full
     - ``cause_4``
     - ``gap_table_stall``, ``gap_table_publish``
   * - Cause step limit, field-error flag
     - ``cause_21``, ``flag_field_error``
     - ``random_formats``
   * - Recovered and out-of-order flags
     - ``flag_recovered``, ``flag_out_of_order``
     - ``recovery_stall``, ``recovery_publish``
   * - Recovery requests and recovered packets
     - ``recovery_requests``, ``recovered_packets``
     - ``recovery_stall``, ``recovery_publish``
   * - Both lines present one unit in the same cycle (two eligible heads of
       one feed, one from each side, with one session, one sequence and one
       header stamp)
     - ``c_same_cycle``
     - ``same_cycle``
   * - Zero, one and two VLAN tags at the filter decision
     - ``c_vlan_none``, ``c_vlan_one``, ``c_vlan_two``
     - ``match``
   * - Filter outcomes checksum and no match
     - ``c_checksum_bad``, ``c_no_match``
     - ``malformed``, ``match``
   * - Reset with a frame in progress, with an AXI4-Lite access in progress
     - ``c_reset_mid_frame``, ``c_reset_mid_access``
     - ``reset_traffic``, ``reset_axil``
   * - A packet emitted from a later message than its first (B covers 100
       to 109 after A delivered 100 to 104)
     - ``c_trimmed_packet``
     - ``trim``
   * - A new session seen while the old session still holds packets
     - ``c_session_change_held``
     - ``session_change``
   * - A bank swap of the slot that a packet in a framer is using
     - ``c_swap_busy_feed``
     - ``bank_swap``
   * - A 32-bit sequence wrap (the tracker pointer advances from the top
       sixteenth of a 2^32 span into the bottom sixteenth of the next)
     - ``c_wrap_32``
     - ``wrap``, ``loss_random``
   * - An out-of-order emit ends short while the gap table holds 16
       entries, and its units are given up
     - ``c_table_full_give_up``
     - Not reached yet
   * - A fill of the oldest gap stored during a drain that reaches the
       gap's end and closes it
     - ``c_stored_fill_closes``
     - ``wait_arrived``, ``skew_drain_stall``
   * - A fill of a published gap stored during a drain
     - ``c_stored_published_fill``
     - ``wait_published``
   * - Held mode under loss: a feed under each policy, a feed whose skew is
       the hold less 256 cycles, and a stalled record output
     - ``loss_stall_feed``, ``loss_publish_feed``, ``loss_skew_edge``,
       ``loss_sink_bursts``
     - ``loss_random``
   * - Recovery answers at once, late, after the abandon deadline and never,
       each counted on a feed that sent a request
     - ``loss_answer_at_once``, ``loss_answer_late``,
       ``loss_answer_after_abandon``, ``loss_answer_never``
     - ``loss_random``
   * - Late copies dropped after a gap was given up, and frame errors on the
       leading line under loss
     - ``loss_late_copies``, ``loss_frame_errors``
     - ``loss_random``

Formal proofs
-------------

Five parts of the block are proved at small sizes with SymbiYosys, where
simulation is least likely to reach the failing case: the free list of the
reorder store, the line FIFO, the block and packet links of the reorder
store, the record sequencer and the round-robin arbiter. Each proof instantiates
one unit in a wrapper under ``dv/formal`` that sets small parameters and
drives the ports within the rules of the neighbouring units, stated as
assumptions. The RAM wrappers fall to their flop form at these sizes.

Yosys reads only immediate assertions and a clocked ``assert property`` of
one expression, so the wrappers write every property as one expression over
registered history. The port properties are also written as concurrent SVA in
the unit's bound checker (``pfh_reorder_store_chk``, ``pfh_line_fifo_chk``,
``pfh_record_seq_chk`` and ``pfh_rr_arb_chk``), so they also run in the
top-level tests, and the store and arbiter checkers in the store unit tests
as well.

You run the proofs with ``make formal``, which calls ``dv/formal/run.sh``.
It starts every ``.sby`` file under ``dv/formal`` at once, runs every task
in it, prints each task's result with its mode, depth and engine, and ends
with a line such as ``13 passed, 0 failed``. A failed or undecided proof, a time-out (600 s a
file) or a missing tool fails the target. Work folders go to
``build/formal``.

.. list-table:: Proofs (``make formal``)
   :header-rows: 1

   * - Proof
     - Unit and size
     - Properties
     - Mode and engine
     - Result
   * - ``free_list``
     - ``pfh_store_free_list``, 8 blocks, 2 feeds, 2 writers
     - Only a listed block is handed out (``a_handout_listed``), never a
       held one to a writer or as a first block (``a_alloc_free``,
       ``a_handle_taken_free``), one grant a cycle (``a_one_alloc``), a
       freed block is listed once (``a_release_unlisted``), the registered
       release names the block that the granted reader still holds
       (``a_release_granted``, ``a_release_block``), every block is
       listed, offered, on its way to a writer or held
       (``a_blocks_conserved``), the free count follows the list less the
       blocks waiting for their handback (``a_free_count``), and held plus
       free blocks equal the store (``a_held_plus_free``)
     - k-induction, depth 3, smtbmc with bitwuzla
     - Proved
   * - ``line_fifo/order``
     - ``pfh_line_fifo``, 4 payload words, 4 packet slots, 2 feeds
     - A word picked freely from a packet picked freely leaves at its own
       place in a read of that packet picked freely (``a_word_data``,
       ``a_word_in_beat``), every read of a packet carries all of its bytes
       and its error flag and no byte that is not yet written
       (``a_read_whole``, ``a_read_written``), a read starts with its first
       beat (``a_read_first``), a drop verdict reads nothing and a store or
       feed verdict reads once (``a_read_owed``), only one read port is
       driven (``a_one_port``), and the two properties of the space task
     - Bounded, depth 9, smtbmc with bitwuzla
     - No failure to depth 9
   * - ``line_fifo/space``
     - ``pfh_line_fifo``, 4 payload words, 4 packet slots, 2 feeds
     - Every payload beat within the admitted length is taken at once
       (``a_beat_ready``), and all space is back once no packet is held
       (``a_space_back``)
     - k-induction, depth 2, smtbmc with bitwuzla
     - Proved
   * - ``store_links``
     - ``pfh_reorder_store``, 4 blocks in 2 banks, 2 feeds, 2 writers
     - A first block is offered and a later block allocated only while no
       packet holds it (``a_handle_unheld``, ``a_alloc_unheld``), a packet
       gets exactly the blocks its length needs (``a_alloc_within``), a
       reader frees only a held block of a packet that its own feed drains
       (``a_free_held``, ``a_free_own_drain``), a packet is handed back only
       once all of its blocks are free, with their count
       (``a_handback_whole``), and held plus free blocks equal the store
       (``a_held_plus_free``)
     - Bounded, depth 16, smtbmc with bitwuzla
     - No failure to depth 16
   * - ``record_seq/order``
     - ``pfh_record_seq``, 2 feeds, 2 engines, result queues of 3 and
       inserted-record queues of 2 entries as in the builds
     - Each feed's records leave in ticket order, none twice and none
       skipped (``a_out_order``, ``a_out_feed``), and the records of a feed
       inside the sequencer and its sources always number the tickets issued
       less those emitted, so none is lost or duplicated
       (``a_flight_count``)
     - k-induction, depth 2, smtbmc with bitwuzla
     - Proved
   * - ``record_seq/progress``
     - ``pfh_record_seq``, 2 feeds, 2 engines, queue depths as above
     - An eligible queue head is taken before as many takes of other heads
       as there are queues, 4 at this size (``a_eligible_taken``), and an eligible record is taken by the second
       of two cycles in which ``m_tready`` is high (``a_take_when_ready``)
     - Unbounded, abc pdr
     - Proved
   * - ``rr_arb/n1`` to ``n13``
     - ``pfh_rr_arb`` with 1, 2, 3, 4, 8, 9 and 13 requesters, every size
       that the two builds use
     - The grant is one-hot, goes only to a requester and matches
       ``grant_index``, ``grant_valid`` is exact, and a steady requester is
       granted within N - 1 advancing grants to others (``a_fair``)
     - Unbounded, abc pdr
     - Proved

One ``make formal`` run, with the five files started at once on 8 cores
busy with other builds (load average about 26), took 3 min 14 s: 193 s for
the free list, 183 s for both sequencer tasks, 169 s for the store links,
95 s for both line FIFO tasks and 39 s for the seven arbiter tasks. The ten
tasks that came before the line FIFO and store link proofs took 76 s one
after another on a quieter machine.

The free-list wrapper assumes that the drain readers free only held blocks,
two readers never the same block in one cycle, that a tracker takes only an
offered first block and hands back no more blocks than its reader freed, and
that writers and trackers ask for no more blocks in a cycle than the free
count shows, which the feed quotas ensure. It also asserts that every block
sits in exactly one place (never used, in the ring, in the prefetch queue,
offered or held) and that the ring and prefetch pointers agree with their
counts. These invariants read internal state and let induction close at
depth 3. They stay out of the bound checker, because at 4,096 blocks they
scan the whole store every cycle, and the checker keeps the equivalent
counts instead. The checker asserts the list count as ``a_list_conserved``,
beside its older ``a_blocks_conserved`` over the free list's internal
counts.

The sequencer wrapper issues each feed's tickets in order, one ticket a
cycle, to an engine or to the feed's inserted-record queue through a
two-deep queue per source, so results reach the sequencer out of ticket
order across engines but in order from each engine. It writes the ticket
into the sequence field, which makes the order visible at ``m_tdata``, and
asserts that each feed's tickets in flight stay within half the ticket
space, which the ticket match relies on (``a_window``).
Records are otherwise constant, and the proof script drops the record fields
that no property reads. The order task also asserts that every queued record
is well formed (feed in range, sequence field equal to its ticket), that the
feed's next ticket runs ahead of the emitted count by the records in the
output register and skid, and that those records carry the next tickets in
order. It reads each queue's entries and checks its pointers modulo that
queue's depth, which it passes to the sequencer. These invariants read
internal state and let induction close at depth 2. Without them abc pdr ran out its 600 s time-out and bmc3 slowed down
sharply past 10 cycles. The progress properties run in a task of their own,
because pdr closes them there and k-induction does not. The bound checker
carries the order through the output stage (``a_out_order``) and the ticket
at each take (``a_ticket_order``), and counts the records in flight over all
feeds together (``a_conserved``), because it does not see the feed of an
arriving record.

The line FIFO wrapper stands for the filter, the recovery input, the
trackers and the feed schedulers. A RAM model stands for the payload macros,
and its read data is free in every cycle that does not follow a read, as the
macros give it. A packet starts only while no packet is
being written, and only with room for its length and a free packet slot, as
the filter admits it. A packet of length zero takes words as they come, as
the recovery input does, up to the bytes that were free at its start, and
holds a beat that is not taken. Beats are full but for the last, and the
last beat may carry no byte, also once its packet has sent every byte it
may. Verdicts
arrive one a cycle, only with room and only for started packets, with any
action and feed and any number of them for a packet. Three free inputs pick
a packet, one of its words and one of its store or feed reads, and the
wrapper compares the word where that read carries it. Because the picks are
free, the proof covers every word of every packet and read up to its depth,
so a word that is lost, duplicated, taken from another packet or placed out
of order fails ``a_word_data``. The wrapper counts packets, verdicts and
read beats at the ports and reads only the packet count and the space
registers, for ``a_space_back``. Both wraps of the FIFO are reached by step
6, as cover statements in the wrapper show when you run the file in cover
mode (``c_read_wraps`` for a read across the end of the payload RAM,
``c_slot_reused`` for the fifth packet). The order task is bounded,
because k-induction would need invariants that tie the picked word to the
payload RAM and the verdict queue, which are not written, and an abc pdr
run at 8 payload words was stopped undecided after about two minutes.
Bounded runs slow down sharply past 9 cycles (depth 10 took 183 s), and a
run at depth 11 outside ``make formal`` also passed, in 168 s. The
space task keeps only the handshake and space properties and adds
invariants over internal state: the packet count agrees with the slot
pointers and stays below the slot count, only the packet being written is
unfinished and its byte count and byte limit are those of the wrapper, free,
reserved and held words add up to the FIFO, the reservation of the packet
being written
covers the rest of its length, a read beat belongs to a queued store or
feed verdict of a held packet, and the verdict queue's pointers agree with
its count. With them induction closes at depth 2. The bound checker
``pfh_line_fifo_chk`` carries the same properties, with an LFSR in place of
the free picks. It follows one packet at a time, one of its words and its
first store or feed read, and lets the packet go once that read ends or its
final verdict is a drop with no read pending.

The store wrapper stands for the writers' sources, the trackers and the
feed schedulers. A tracker takes an offered first block for a packet of 1 to
96 bytes (one or two blocks), queues the packet at one of the two sources
and, if its list is not empty, writes the packet link from the list tail in
the same cycle. It takes a block only while the blocks promised to packets
not yet handed back, plus one offered first block per feed, fit in the
store, so a writer never waits for a block that is not there. Each source
writes its packets in order and holds a beat until it is taken. A scheduler
drains one to four packets from the head of its list and holds the request
until it is taken, and the packets may still be waiting for their writer.
The wrapper keeps a shadow of every block (held or not, and its packet), of
each packet's feed, size and freed blocks, and of the lists, and reads the
store's allocation and free grants by name. Blocks collide at 4 blocks in 2
banks, the smallest store the unit builds. With two first blocks offered, a
freed block is taken again as a first block at step 14 and as a later block
of a packet at step 15 (cover statements ``c_reuse_first`` and
``c_reuse_next``), so depth 16 includes the first reuse. A cover run to
depth 20 outside ``make formal`` reached no second free of a reused block
(``c_free_again``). The proof leaves out insertion in the middle of a
list (where the tracker writes two links), packets of three or more blocks,
reset under traffic, the payload data and the emitted beats.

Insertion in the middle of a list needs no proof of its own. The store keeps
one packet link per block and feed and never reads a list as a whole. A
middle insertion reaches it as two link writes, one from the packet before
the new one and one from the new packet, and each is an ordinary write of
one entry, which the wrapper's appends already make to every block. The
store reads a packet link only after a drain start that covers it, and the
rule that a link is written at least one cycle before such a start, and
never from a packet of a run being drained, is an assumption of the wrapper
and of the store unit testbench. The store unit test ``links`` inserts
packets in the middle of lists at full link rate.

Packets of three or more blocks are not covered by the bounded depth. Such a
packet is the only case in which a reader steps from a block that is neither
the first nor the last to another one (``need_blink`` stays high after the
first step) and in which a writer allocates more than one further block. The
wrapper takes a ``MAX_BLOCKS`` parameter for this. With one feed, two
sources, 4 blocks and ``MAX_BLOCKS`` set to 3, a bounded run at depth 22
outside ``make formal``, on the store before its grants to the writers and
the free requests were registered, found no failure in steps 0 to 17 and ran out its
40-minute time-out in step 18. A cover run for the
handback of a three-block packet (``c_handback_longest``) ran out its 600 s
time-out at step 9, so it is not known whether 18 steps reach that
handback. The run is unfinished and is no proof. Packets of three or more
blocks are covered by simulation only: the store unit tests ``sizes``,
``reserve`` and ``random`` and the top-level tests. The bound
checker ``pfh_reorder_store_chk`` follows every block to its packet in the
same way and asserts ``a_handle_unheld``, ``a_free_held`` and
``a_handback_whole``, with the count of blocks given to the packet in place
of the size from its length. In place of ``a_free_own_drain`` it asserts
that the feed frees only blocks of its own packets that are not yet handed
back (``a_free_own_feed``), because it does not see which packets a drain
covers.

Every proof was shown to fail on a fault planted in a copy of its unit, run
once outside the product.

.. list-table:: Planted faults
   :header-rows: 1

   * - Fault in the copy
     - Proof
     - Failed assertion
   * - The ring read pointer of ``pfh_store_free_list`` never advances
     - ``free_list``, run bounded to 24 cycles with the port properties only
     - ``a_handout_listed`` at cycle 11, a block handed out twice
   * - The free count takes only writer 0's grants
     - ``free_list``, run bounded to 12 cycles
     - ``a_free_count`` and ``a_held_plus_free`` at cycle 4
   * - The arbiter mask keeps the granted requester (``>=`` for ``>``)
     - ``rr_arb/n4``
     - ``a_fair`` at cycle 7
   * - The grant also sets every masked requester
     - ``rr_arb/n4``
     - ``a_grant_onehot`` at cycle 2
   * - The next ticket steps by 2
     - ``record_seq/order``, run bounded to 12 cycles
     - ``a_next_take`` at cycle 5, and ``a_out_order`` at cycle 7 in a run
       without the induction invariants
   * - A result queue is popped on every take, granted or not
     - ``record_seq/order``, run bounded to 12 cycles
     - ``a_flight_count`` at cycle 6, a record lost
   * - The sequencer's arbiter never advances
     - ``record_seq/progress``, run bounded to 16 cycles
     - ``a_eligible_taken`` at cycle 9
   * - The even payload bank of ``pfh_line_fifo`` reads the same row as the
       odd bank when a read starts on an odd word
     - ``line_fifo/order``
     - ``a_word_data`` at cycle 6
   * - The line FIFO frees a packet's space on every verdict, not only the
       last
     - ``line_fifo/order`` and ``line_fifo/space``
     - ``a_space_back`` at cycle 4, and the induction step of the space
       task fails
   * - The line FIFO is ready only while unreserved words are free
     - ``line_fifo/order`` and ``line_fifo/space``
     - ``a_beat_ready`` at cycle 3, and the induction step of the space task
       fails at ``a_beat_ready``
   * - The line FIFO is not ready with no free word for a packet that has
       sent every byte it may
     - ``line_fifo/order`` and ``line_fifo/space``
     - ``a_beat_ready`` at cycle 6, and the induction step of the space task
       fails at ``a_beat_ready``
   * - The line FIFO drives the payload banks' output for as long as a beat
       waits, with no held copy
     - ``line_fifo/order``
     - ``a_word_data`` at cycle 5
   * - A store writer links each new block from itself instead of from the
       block before it
     - ``store_links``
     - ``a_free_held`` at cycle 12, a block freed that no packet holds
   * - A drain reader hands a packet back with one block more than it freed
     - ``store_links``
     - ``a_handback_whole`` at cycle 9

The free-list and sequencer-order faults end undecided in the k-induction
runs, which fails the target as well, and the bounded runs give their
counterexamples. The arbiter fault in the sequencer was run bounded because
pdr had not found its counterexample after a few minutes.

The checker forms of the new properties were run once on copies with the
same kind of fault. With the even-bank fault, ``a_word_data`` fails in
``overload``, ``full_rate`` and ``random_formats`` on the small build, while
``le32_pair`` and ``trim`` pass, because no read in them starts on an odd
word. With the writer link fault, ``a_free_held`` fails in the store unit
test ``links`` on the small store.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds 34 deliberate one-line
faults in the RTL. Rows 1 to 32 were drawn by ``dv/mutants/draw.py`` with
``shuf`` from a fixed list of operators. Rows 33 to 36 were written by hand
in the tracker's high-word sequence compare, each in an arm that only a
packet or gap bound across a 2^32 boundary, or 2^63 units away, reaches,
and ``seq64_boundary`` and ``seq64_span`` catch them. Each row gives the file, the line number, the old
and new text, the tests that must catch the fault and a note. You run the
whole table with ``make mutants``, which is part of the CI command.

Thirty rows were drawn, half of them in control logic. Row 11 has left the
table because its line is gone. It named the older-beat term of
``fault_in_bad_beat`` in ``pfh_msg_framer.sv``, which is read only where the
older beat is not a last beat with a frame error and so is never true. Its
eqy proof showed the row equivalent, and the term was then removed. Row 31
was then drawn from the framer by ``draw.py`` to keep 30 rows. It survived
the framer's tests and is waived, with its reason in the table. Row 24 has
left the table too. It forced ``gap.wr_fresh`` in ``pfh_seq_packet.sv``, a
flag that the tracker never set, and the flag and the gap controller's
fresh-deadline write were removed. Row 32 was drawn from the tracker's files
by ``draw.py`` in its place. The earlier runs under Results below were made
with rows 1 to 30. The tracker's rows (21 to 23, 25, 26 and 32) were run
again on their own after the tracker's area and timing changes, with
``dv/mutants/run.sh`` on a table that held only them: every row but the
waived row 25 was killed, row 32 by ``small/gap_table_stall``. The results
below give the rows' current lines and, for the other units, the last whole
run.

For every row, ``dv/mutants/run.sh`` copies the tracked files into a folder
of its own under ``build/mutants``, replaces the line in that copy and runs
the named tests there with the suite's own runner. The design in the
repository is never changed. A row whose line no longer reads as drawn is
refused and fails the run. When you move or split a named line, update the
row's line number (``draw.py --relocate`` does it) and keep the drawn text.

The test column takes one of these forms. TESTS is a comma-separated list,
and each test runs on the seeds that its suite's list gives it.

.. list-table::
   :header-rows: 1

   * - Form
     - Runs
   * - ``top:BUILD:TESTS``
     - Top-level tests on the ``small`` or ``large`` testbench
   * - ``store:BUILD:TESTS``
     - Reorder store unit tests at one size
   * - ``fx:TESTS``
     - Extraction engine unit tests
   * - ``eqy:MODULE[:NET]``
     - An equivalence proof of the mutated module against the unchanged one
   * - ``waived``
     - Nothing. The reason stands in the row's note, and at most two rows may be waived

Before any mutant, every named test is run once on an unchanged copy, and a
row whose tests fail there is reported as not run. The mutants then run
three at a time (``MUTANT_JOBS``), and each build uses two jobs. All copies
share one ccache folder with the copy as its base folder, and under ccache
the testbenches are split into small files without a precompiled header, so
a mutant recompiles only the files that its fault changed. The top-level
cases are written once by the reference run and linked into every copy.

A row is killed when a named test reports a failure that is not on its
suite's known-issue list. A cycle watchdog of a testbench counts, because it
is a check of the test. A testbench that does not build, a run that reaches
the wall-clock limit (``MUTANT_TIMEOUT``, 2,400 s a row) or a run that prints
no result is not a kill, and ``make mutants`` fails on it as it does on a
survivor.

A row that no test can catch is proved equivalent with eqy. Gold is the
module read from the unchanged copy and gate the same module from the
mutant's copy, both through ``read_slang``. The collect rule ``join *`` keeps
the partitions few, and every partition is proved by SymbiYosys with
``abc pdr``, which gives an unbounded proof. When the row names a NET, that
net is left unmatched on both sides, because the mutated net itself differs.
The ports and every other register and net of the module must still agree.
The set-up was checked on row 10, which is not equivalent, and eqy found its
``frame_open`` partition different. The eqy ``sat`` strategy is not used, because with the same
set-up it reported row 10 as equivalent.

Results
~~~~~~~

In a CI run from a clean clone with an empty compiler cache, on 8 cores
shared with a synthesis run, ``make mutants`` took 10 min 38 s, of which the
reference runs took 4 min 51 s. It gave the same results, and ccache answered
82% of its compiles.

An earlier run of the whole table by ``make mutants`` passed, with 27 rows
killed, 2 proved equivalent and 1 waived. It took 16 min 30 s on a shared
8-core machine at a load average of 18 to 33, with 15 min 17 s of user and
1 min 51 s of system time. Every one of its 2,988 compiles was answered by
ccache, because the same testbenches and mutants had been built by earlier
runs, so the figure leaves out the C++ compile. Its longest rows were the eqy
proof of row 11 (641 s) and row 2 (370 s). Row 2 hangs the engine, which the
engine testbench reports as drain time-outs and then ends at its cycle
watchdog.

An earlier run, whose cache held only the unchanged small top-level
testbench, took 45 min 52 s at a load average of 30 to 47, with 33 min 45 s
of user and 3 min 37 s of system time. Its longest row was row 13 (1,176 s),
because removing the chunk loop changes much of the framer's generated code.
That run named longer test lists for rows 6, 7, 10, 18 and 21 to 30, and
each row now names the test that killed it there. Row 21 survived all six of
its tests, and ``give_back_fill`` was written for it. No run has been timed
on an idle machine or from an empty cache, so the CI budget of about 10
minutes for the mutants is not shown.

.. list-table:: Mutant results (``make mutants``)
   :header-rows: 1

   * - Row
     - Unit
     - Line
     - Result
   * - 1
     - fx
     - ``pfh_fx_rescale.sv:98``
     - killed by ``varint 14``
   * - 2
     - fx
     - ``pfh_fx_results.sv:67``
     - killed by ``byte_modes 11``
   * - 3
     - fx
     - ``pfh_fx_results.sv:68``
     - killed by ``byte_modes 11``
   * - 4
     - fx
     - ``pfh_fx_converter.sv:224``
     - killed by ``ascii 13``
   * - 5
     - fx
     - ``pfh_fx_converter.sv:226``
     - killed by ``ascii 13``
   * - 6
     - ingress
     - ``pfh_ingress_filter.sv:182``
     - killed by ``small/latch``
   * - 7
     - ingress
     - ``pfh_ingress_filter.sv:187``
     - killed by ``small/latch``
   * - 8
     - ingress
     - ``pfh_ingress_filter.sv:184``
     - killed by ``small/match``
   * - 9
     - ingress
     - ``pfh_ingress_parse.sv:220``
     - proved equivalent by eqy
   * - 10
     - ingress
     - ``pfh_ingress_parse.sv:236``
     - killed by ``small/latch``
   * - 11
     - out
     - ``pfh_msg_framer.sv:328``
     - proved equivalent by eqy, then left the table with its line
   * - 12
     - out
     - ``pfh_msg_framer.sv:604``
     - killed by ``small/two_ranges``
   * - 13
     - out
     - ``pfh_msg_framer.sv:190``
     - killed by ``small/framing``
   * - 14
     - out
     - ``pfh_msg_framer.sv:188``
     - killed by ``small/framing``
   * - 15
     - csr
     - ``pfh_csr_banks.sv:47``
     - killed by ``small/bank_swap``
   * - 16
     - csr
     - ``pfh_csr_banks.sv:52``
     - killed by ``small/bank_swap``
   * - 17
     - csr
     - ``pfh_csr.sv:472``
     - killed by ``small/first_cycle``
   * - 18
     - csr
     - ``pfh_csr.sv:481``
     - killed by ``small/latch``
   * - 19
     - common
     - ``pfh_rr_arb.sv:47``
     - killed by ``small/empty 1``
   * - 20
     - common
     - ``pfh_ram_1r1w.sv:156``
     - killed by ``small/empty 1``
   * - 21
     - seq
     - ``pfh_seq_packet.sv:313``
     - killed by ``small/give_back_fill``
   * - 22
     - seq
     - ``pfh_seq_packet.sv:379``
     - killed by ``small/defer_head``
   * - 23
     - seq
     - ``pfh_seq_packet.sv:324``
     - killed by ``small/two_ranges``
   * - 25
     - seq
     - ``pfh_seq_packet.sv:146``
     - waived
   * - 26
     - seq
     - ``pfh_seq_packet.sv:150``
     - killed by ``small/recovery_publish``
   * - 27
     - store
     - ``pfh_store_writer.sv:98``
     - killed by ``small/empty 1``
   * - 28
     - store
     - ``pfh_store_writer.sv:126``
     - killed by ``small/empty 1``
   * - 29
     - store
     - ``pfh_store_reader.sv:282``
     - killed by ``small/links 4``
   * - 30
     - store
     - ``pfh_store_reader.sv:336``
     - killed by ``small/empty 1``
   * - 31
     - out
     - ``pfh_msg_framer.sv:363``
     - waived, after it survived ``small/framing``, ``small/malformed`` and ``small/two_ranges``
   * - 32
     - seq
     - ``pfh_seq_commit.sv:514``
     - killed by ``small/gap_table_stall``
   * - 33
     - seq
     - ``pfh_seq_tracker.sv:512``
     - killed by ``small/seq64_boundary``
   * - 34
     - seq
     - ``pfh_seq_tracker.sv:512``
     - killed by ``small/seq64_span``
   * - 35
     - seq
     - ``pfh_seq_tracker.sv:505``
     - killed by ``small/seq64_span``
   * - 36
     - seq
     - ``pfh_seq_tracker.sv:513``
     - killed by ``small/seq64_span``
