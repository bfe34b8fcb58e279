.. ----------------------------------------------------------------------------
.. interface.rst : Heifer-SCL interface and decoding specification
.. ----------------------------------------------------------------------------

#####################################
Heifer-SCL interface specification
#####################################

1 Design
========

Heifer-SCL decodes the polar-coded downlink control channels of 5G NR. It takes the
descrambled soft bits of one CORESET on an AXI4-Stream input, decodes a list of PDCCH
candidates (a blind search) or one PBCH block with a successive-cancellation list (SCL)
decoder, and writes one result record per candidate on an AXI4-Stream output. Software
configures it through APB4 and is told of the end of a job by an interrupt.

The list size L is set per job from 1 to the parameter ``L_MAX``. Mother codes of 32 to
512 bits are supported by the decoder, and the candidates that reach it through the
ports use 128, 256 or 512. Code construction, rate matching, the CRC and RNTI masking
follow 3GPP TS 38.212, "NR; Multiplexing and channel coding", sections 5.1, 5.3.1,
5.4.1 and 7.3.2 for DCI and section 7.1 for the BCH.

All arithmetic of the decoder is fixed by section 11, so a bit-true model reproduces
every record, including its path metric.

1.1 Memories
------------

The LLR stages of the decoder and the CORESET store share 48 register-file macros of 32
rows by 46 bits (fakeregfile_32x46, one read and one write port). Three macros side by
side form a trio of 138 bits, and the 16 trios hold the a-half and b-half of each of the
eight lanes (trio 2l + h for lane l and half h). The trios are built at every value of
``L_MAX``. Trios 2·``L_MAX`` and above hold no LLRs and serve the store only. The use of
the macro rows is given below.

==============  ==========  ==========================================================
Rows            Client      Contents
==============  ==========  ==========================================================
0 to 14         core        LLR stages 5 to 8 of the lane half, 16 LLRs of 8 bits a row
15 to 28        store       CORESET soft bits, 16 soft bits of 6 bits a row
29 to 31        none        unused
==============  ==========  ==========================================================

Store row r holds soft bits 16r to 16r+15 and is placed in trio r mod 16 at macro row
15 + floor(r/16). The CORESET takes 216 store rows. A read of the 16 soft bits that
start at quad q (soft bit 4q) needs store rows floor(q/4) and floor(q/4)+1, which lie in
neighbouring trios and are read in one cycle.

The CCE buffer writes one store row for every two beats of a stream, beat 2r in the low
half of row r and beat 2r+1 in the high half. The row is written in the cycle in which
its second beat is accepted. A stream of an odd number of beats ends with beat 2r, which
writes row r at once with its high half set to zero soft bits. Beats past the 432nd are
not written. The buffer writes the store only while ``s_axis_tready`` is high
(section 5.3), so never while a job holds the buffer, and the decode core writes the
macros only while a job holds it. The write ports of all macros therefore belong to the
store between jobs and to the core during a job, and the owner changes only with the
buffer's hold flag.

Both clients read during a job, because rate recovery of the next hypothesis runs while
the core decodes. The core reads every one of its trios in a cycle or none, and it
always wins. A store read is granted in every cycle in which the core
issues no macro read, so the decode never waits for the store. The read data of a
granted store read is present at the macro outputs for the following cycle only and is
captured in that cycle. A denied read holds only the address stage of rate recovery.

The core writes an LLR row one cycle after the cycle that computes it, from its result
register. A read of that row issued in the computing cycle takes the row from the result
register, and a read issued in the write cycle takes it from a copy of the result
register kept for one more cycle, because the macro returns the old row in both cases.
The core announces its macro reads one cycle ahead from a register of the sequencer, so
the read-port owner is also selected by a flop.

The N channel LLRs of a hypothesis are held in flops, in four columns of 32 rows by 32
bits. Column c holds LLRs 4c to 4c+3 of every 16-LLR row, so lambda[x] is placed in row
floor(x/16) of column floor(x/4) mod 4, and each column takes one write a cycle. Rate
recovery writes y_m for m = 16t to 16t+15 (section 11.8, punctured and shortened
positions included) as step t of four quads, and quad q goes to the column of
lambda[J(16t + 4q)]. A step whose quads lie in four different columns is written in one
cycle. A step in which two quads share a column is written over two cycles, and the
next step is delayed by one cycle. This applies to all 8 steps at N = 128, to 12 of the
16 steps at N = 256 and to none at N = 512. The records do not depend on the column
layout.

2 Ports and parameters
======================

The block has one clock and one synchronous reset. Every port is sampled on the rising
edge of ``clk``. The ports are listed below.

=====================  =====  ======  ===============================================
Signal                 Dir    Width   Description
=====================  =====  ======  ===============================================
``clk``                in     1       clock, 333 MHz
``rst_n``              in     1       synchronous reset, active low
``paddr``              in     12      APB4 address (byte address, bits 1:0 ignored)
``psel``               in     1       APB4 select
``penable``            in     1       APB4 enable
``pwrite``             in     1       APB4 write
``pwdata``             in     32      APB4 write data
``pstrb``              in     4       APB4 write strobes
``pprot``              in     3       APB4 protection (ignored)
``prdata``             out    32      APB4 read data
``pready``             out    1       APB4 ready
``pslverr``            out    1       APB4 error
``s_axis_tdata``       in     48      soft bits, eight 6-bit LLRs a beat
``s_axis_tvalid``      in     1       input valid
``s_axis_tready``      out    1       input ready
``s_axis_tlast``       in     1       last beat of a CORESET
``m_axis_tdata``       out    64      record beat
``m_axis_tvalid``      out    1       output valid
``m_axis_tready``      in     1       output ready
``m_axis_tlast``       out    1       last beat of a record
``irq``                out    1       interrupt, level, active high
=====================  =====  ======  ===============================================

The parameters are listed below.

==========  =======  ===========================================================
Parameter   Default  Description
==========  =======  ===========================================================
``L_MAX``   8        largest list size, 1 to 8, with lanes 0 to ``L_MAX``-1 built
==========  =======  ===========================================================

3 APB4 access
=============

The slave inserts no wait states. ``pready`` is high in every access phase, so every
transfer completes in the cycle after its setup phase. Write data takes effect in the
cycle after the access phase. ``pprot`` is ignored.

A transfer ends with ``pslverr`` high, and has no effect, in the cases below.

- The address is not in the register map of section 4.
- A write has ``pstrb`` other than 4'b1111.
- A write to a read-only register.
- A write to a register that is locked while a job runs (section 6.4).
- A write to ``CTRL`` with more than one command bit set.
- A write of ``CTRL.START`` that is refused (section 6.2).
- A write to ``DESC_PUSH`` while the queue holds 48 descriptors.

A read of a write-only register returns zero with no error. A refused transfer returns
``prdata`` zero. ``pstrb`` is judged on writes only.

4 Registers
===========

4.1 Register map
----------------

The registers are listed below. Offsets are byte addresses within the 4 KiB window.
Access types are RO (read-only), RW (read-write), WO (write-only, reads zero) and W1C
(write one to clear).

===========  ===================  ======  =========================================
Offset       Name                 Access  Description
===========  ===================  ======  =========================================
0x000        ``ID``               RO      block identifier, 0x48465343
0x004        ``PARAM``            RO      build parameters
0x008        ``CTRL``             WO      commands
0x00C        ``JOB_CFG``          RW      job configuration (locked while busy)
0x010        ``STATUS``           RO      block state
0x014        ``IRQ_STATUS``       W1C     interrupt causes
0x018        ``IRQ_ENABLE``       RW      interrupt enables
0x01C        ``DESC_PUSH``        WO      appends a descriptor (locked while busy)
0x020        ``CNT_DECODED``      RO      hypotheses decoded by the current or last job
0x024        ``CNT_DUPLICATE``    RO      records served by another descriptor's decode
0x028        ``CNT_SKIPPED``      RO      SKIPPED records of the current or last job
0x02C        ``CNT_INVALID``      RO      INVALID records of the current or last job
0x030        ``CNT_CYCLES``       RO      busy cycles of the current or last job
0x100-0x17C  ``RNTI[0..31]``      RW      RNTI table, entry e at 0x100 + 4e (locked)
0x200-0x2BC  ``DESC[0..47]``      RO      descriptor queue, entry i at 0x200 + 4i
===========  ===================  ======  =========================================

4.2 Fields
----------

The fields of each register are listed below. Bits not listed read zero and are
ignored on write.

==============  =======  =================  ========  ============================================
Register        Bits     Field              Reset     Description
==============  =======  =================  ========  ============================================
``PARAM``       3:0      ``L_MAX``          L_MAX     largest list size
``PARAM``       21:16    ``QUEUE_DEPTH``    48        descriptor queue depth
``PARAM``       29:24    ``CCE_DEPTH``      32        CCE buffer depth
``CTRL``        0        ``START``          0         starts a job
``CTRL``        1        ``DISCARD``        0         discards a loaded, unused CORESET
``CTRL``        2        ``CLEAR_QUEUE``    0         empties the descriptor queue
``JOB_CFG``     1:0      ``MODE``           0         0 PDCCH blind search, 1 PBCH decode
``JOB_CFG``     11:8     ``LIST_SIZE``      1         list size L
``JOB_CFG``     21:16    ``BUDGET``         48        most hypotheses decoded, 0 to 63
``STATUS``      0        ``BUSY``           0         a job is running
``STATUS``      1        ``LOADED``         0         the CCE buffer holds an unused CORESET
``STATUS``      2        ``RECEIVING``      0         a CORESET stream has begun, not ended
``STATUS``      13:8     ``CCE_COUNT``      0         whole CCEs of the last complete stream
``STATUS``      21:16    ``QUEUE_COUNT``    0         descriptors in the queue
``IRQ_STATUS``  0        ``JOB_DONE``       0         a job has ended
``IRQ_STATUS``  1        ``STREAM_ERR``     0         a stream exceeded 32 CCEs
``IRQ_STATUS``  2        ``CONFIG_ERR``     0         a START was refused for its configuration
``IRQ_ENABLE``  2:0      as IRQ_STATUS      0         enables of the three causes
``DESC_PUSH``   4:0      ``FIRST_CCE``      \-        first CCE, 0 to 31
``DESC_PUSH``   12:8     ``AGG_LEVEL``      \-        aggregation level, 1, 2, 4, 8 or 16
``DESC_PUSH``   23:16    ``PAYLOAD``        \-        DCI payload size A in bits
``DESC_PUSH``   25:24    ``RNTI_LIST``      \-        RNTI list, 0 to 3
``CNT_*``       31:0     ``COUNT``          0         counter value
``RNTI[e]``     15:0     ``VALUE``          0         RNTI value
``RNTI[e]``     16       ``ENABLE``         0         entry takes part in RNTI matching
``DESC[i]``     25:0     as DESC_PUSH       0         descriptor i as pushed, zero past the count
==============  =======  =================  ========  ============================================

Entry e of the RNTI table belongs to list e/8 (integer division), so each of the four
lists holds eight entries. Descriptor fields are stored as written, including values
that make the descriptor invalid, and ``DESC[i]`` returns them in the ``DESC_PUSH``
layout.

The counters are cleared when a job starts and count until it ends.
``CNT_DECODED`` counts decoded hypotheses, ``CNT_DUPLICATE`` the FOUND and NOT_FOUND
records of descriptors that are not the first member of their hypothesis, and
``CNT_CYCLES`` the cycles in which ``STATUS.BUSY`` is one, saturating at 2^32-1. A read
of ``CNT_CYCLES`` during a job returns the busy cycles before the cycle of its access
phase. While a job runs, the counters move as the scheduler issues hypotheses and orders
records, ahead of the output stream. Their values are final when JOB_DONE is set.

5 CORESET input stream
======================

5.1 Beat layout
---------------

A CORESET is streamed as one AXI4-Stream packet of soft bits in CCE order, 108 soft bits
(LLRs) per CCE, starting with CCE 0. Beat b carries LLRs 8b to 8b+7. LLR 8b+m is placed
in ``s_axis_tdata[6m+5:6m]`` as a 6-bit two's-complement value from -32 to 31. A
positive LLR favours bit 0. ``s_axis_tlast`` marks the last beat.

5.2 Loading
-----------

Each stream is written into the CCE buffer from LLR 0. The first beat sets
``STATUS.RECEIVING``. The beat with ``s_axis_tlast`` clears it, sets ``STATUS.LOADED``
and latches ``CCE_COUNT`` as floor(8B/108) capped at 32, where B is the number of beats
of the stream, padding included. A stream of one beat never shows ``RECEIVING``. A
stream has at most 432 beats that are stored (32 CCEs). Later beats of the same stream
are accepted and dropped, and the first of them sets ``IRQ_STATUS.STREAM_ERR``. The bit
reads as one from the second cycle after the cycle in which that beat is taken, and a
W1C write whose access phase falls in the cycle between leaves it set.

5.3 Ready rule
--------------

``s_axis_tready`` is high unless one of the following holds.

- ``rst_n`` is low.
- ``STATUS.LOADED`` is one, so a loaded CORESET is never overwritten before a job has
  used it or software has discarded it.
- A job has taken the buffer (section 6.3) and has not yet ended.

A source can therefore send the next CORESET as soon as it has one. The stream waits
until the previous CORESET has been used.

``CTRL.DISCARD`` clears ``LOADED`` and ``CCE_COUNT`` while no job runs. It has no
effect on a stream in progress, and none when nothing is loaded.

6 Jobs
======

6.1 Sequence
------------

Software writes the RNTI table, pushes descriptors and writes ``JOB_CFG`` while the
block is idle, then writes ``CTRL.START``. The CORESET can arrive before or after
START. The normal sequence is listed below.

1. START is accepted and ``STATUS.BUSY`` is set.
2. The job waits until ``STATUS.LOADED`` is one, then takes the buffer (section 6.3).
3. The scheduler scans the queue and decodes the hypotheses (section 7).
4. Every record of the job is accepted on the output stream.
5. ``STATUS.BUSY`` clears, ``IRQ_STATUS.JOB_DONE`` is set and the descriptor queue is
   emptied, all in one cycle, within 8 cycles of the acceptance of the last record beat.

A PDCCH job whose queue is empty does not wait for a CORESET and does not take the
buffer. It ends within 8 cycles of START with no record, and ``LOADED`` is unchanged.

6.2 START
---------

A write of ``CTRL.START`` is refused with ``pslverr`` when a job is running. It is also
refused, and ``IRQ_STATUS.CONFIG_ERR`` is set, when ``JOB_CFG`` is invalid:
``LIST_SIZE`` is 0 or above ``L_MAX``, ``MODE`` is 2 or 3, or ``MODE`` is PBCH while the
queue is not empty. A refused START starts nothing. A ``CTRL`` write that is refused for
its strobes or for more than one command bit is void before START is judged, so it sets
no CONFIG_ERR.

6.3 Taking the buffer
---------------------

A job takes the buffer in the first cycle in which it is running and ``LOADED`` is one.
Taking clears ``LOADED``. ``CCE_COUNT`` keeps its value and is the count that validity
uses (section 7.1). From this cycle until the job ends, ``s_axis_tready`` is low, so the
buffer never changes under a running job.

6.4 Locks
---------

While ``STATUS.BUSY`` is one, writes to ``JOB_CFG``, ``RNTI[e]``, ``DESC_PUSH`` and
``CTRL`` (any value, including zero) are refused with ``pslverr``. While idle, a ``CTRL``
write with no command bit has no effect and no error. ``IRQ_STATUS`` and ``IRQ_ENABLE``
stay writable, and every register stays readable.

``CTRL.CLEAR_QUEUE`` empties the queue while idle. ``DESC_PUSH`` appends at position
``QUEUE_COUNT``.

The lock follows ``STATUS.BUSY`` as it reads in the cycle of the access phase. The end
of a job clears BUSY, sets JOB_DONE and empties the queue in one step, so a write whose
access phase falls in the first idle cycle is accepted and kept.

7 Search
========

7.1 Validity
------------

Every queued descriptor is classified first. A descriptor is invalid if any of the
following holds, where AL is ``AGG_LEVEL``, A is ``PAYLOAD`` and the loaded count is the
``CCE_COUNT`` taken by the job.

- AL is not 1, 2, 4, 8 or 16.
- A is below 12 or above 140.
- ``FIRST_CCE`` + AL exceeds the loaded count.
- A + 24 exceeds 108·AL.
- The RNTI list of the descriptor has no enabled entry.

An invalid descriptor gets an INVALID record, is never decoded, is never a member of a
hypothesis and uses no budget.

7.2 Hypotheses
--------------

Two valid descriptors belong to the same hypothesis when ``FIRST_CCE``, ``AGG_LEVEL``
and ``PAYLOAD`` are all equal. A hypothesis is decoded once for all of its members. Its
first member is the member with the lowest index. Its RNTI set is the union of the
enabled entries of the members' lists.

Candidates that overlap without being equal, such as an aggregation-level-16 candidate
that contains an aggregation-level-8 one, are separate hypotheses. Each is decoded from
the same soft bits, and each can be FOUND. Note that a level-16 candidate whose first
eight CCEs hold a level-8 DCI of the same size normally decodes that DCI, because both
levels use the same N = 512 code and the second half only adds repetitions.

7.3 Budget and scan
-------------------

The scheduler scans the queue in index order. At index i the following applies.

- An invalid descriptor gets its INVALID record.
- A valid descriptor that is not the first member of its hypothesis gets no record here,
  because its record is placed with the first member, or it gets SKIPPED below.
- At the first member of a hypothesis, when fewer than ``BUDGET`` hypotheses have been
  decoded in this job, the hypothesis is decoded and the records of all its members are
  placed here, the first member first and the others in ascending index.
- Otherwise, every valid descriptor whose hypothesis has not been decoded gets a SKIPPED
  record at its own index.

A budget of zero is legal and skips every valid descriptor. The record order is
therefore fully set by the queue, the RNTI table, the loaded count and the budget. Each
descriptor gets exactly one record.

7.4 PBCH job
------------

A PBCH job decodes one block with A = 32, K = 56, E = 864 and N = 512 from LLRs 0 to 863
of the CORESET. It yields one record. The record is INVALID when fewer than 8 CCEs were
loaded, and no decode takes place. A PBCH job ignores ``BUDGET``. It counts one decoded
hypothesis in ``CNT_DECODED``, or one record in ``CNT_INVALID``.

8 Result records
================

8.1 Packet layout
-----------------

Each record is one packet on the output stream. The first beat is the header. A FOUND
record is followed by ceil(A/64) payload beats. ``m_axis_tlast`` is high on the last
beat of each record and low while ``m_axis_tvalid`` is low. The header fields are listed
below.

=======  ================  ==========================================================
Bits     Field             Value
=======  ================  ==========================================================
5:0      ``INDEX``         descriptor index (0 for PBCH)
7:6      ``STATUS``        0 FOUND, 1 NOT_FOUND, 2 SKIPPED, 3 INVALID
13:8     ``FIRST_MEMBER``  first member of the hypothesis, or ``INDEX`` when SKIPPED or
                           INVALID (0 for PBCH)
15:14    ``RNTI_LIST``     descriptor's ``RNTI_LIST`` field (0 for PBCH)
18:16    ``RNTI_ENTRY``    matched entry within the list when FOUND, else 0 (0 for PBCH)
19       ``PBCH``          1 for the PBCH record
27:20    ``PAYLOAD``       descriptor's ``PAYLOAD`` field (32 for PBCH)
36:32    ``AGG_LEVEL``     descriptor's ``AGG_LEVEL`` field (8 for PBCH)
44:40    ``FIRST_CCE``     descriptor's ``FIRST_CCE`` field (0 for PBCH)
63:48    ``METRIC``        path metric of the winning path when FOUND, else 0
=======  ================  ==========================================================

Bits 31:28, 39:37 and 47:45 are zero.

Payload bit a_i (a_0 is the first bit of the DCI or of the PBCH payload) is placed in
payload beat floor(i/64), bit i mod 64. Unused bits of the last payload beat are zero.

8.2 Flow control
----------------

``m_axis_tvalid`` stays high, with the data held, until the beat is accepted. Records of
one job leave in the order of section 7.3, and the output can be held off for any time
without loss.

9 Interrupt
===========

``irq`` is high while any bit of ``IRQ_STATUS`` and the same bit of ``IRQ_ENABLE`` are
both one. It is driven from a register, gated by ``rst_n``, so it follows a change of
either register one cycle later and is low throughout reset. When a W1C write meets an
event that sets the same bit in one cycle, the event wins and the bit stays set.

10 Reset
========

The block has one clock domain, so a reset always covers the whole block. While
``rst_n`` is low, ``pready``, ``s_axis_tready``, ``m_axis_tvalid`` and ``irq`` are low,
so no port completes a transfer. A reset abandons any job and any record in flight and
returns every register to its reset value, which empties the queue, clears the RNTI
table, clears ``LOADED`` and ``RECEIVING`` and drops a partly received stream. All three
ports work normally from the first cycle after ``rst_n`` rises. An APB transfer and an
input beat can complete in that cycle, and the output stream, which holds nothing after
a reset, is ready to carry the first record of the next job.

``rst_n`` does not reset the CORESET source or the record sink. When a source goes on
with a CORESET cut by a reset, the block loads the remaining beats from LLR 0 as a new
CORESET with no error (after a reset that follows beat 200 of 432, the last 232 beats
load with ``CCE_COUNT`` 17). A record cut after some of its beats ends without
``m_axis_tlast``, and the sink reads the header of the next record as its payload. The
CORESET source and the record sink must be reset with the block, or restarted at a
packet boundary, because a packet cut by a reset is neither finished nor recognised
afterwards.

11 Decoding
===========

This section fixes the decode of one hypothesis bit for bit.

11.1 Hypothesis parameters
--------------------------

A PDCCH hypothesis has payload size A, K = A + 24, E = 108·AL and the soft bits
e_k = LLR[108·FIRST_CCE + k] for k = 0 to E-1. A PBCH block has A = 32, K = 56,
E = 864 and e_k = LLR[k]. Input LLRs are sign-extended to 8 bits.

11.2 Mother code length
-----------------------

N = 2^n with n = max(min(n1, n2, 9), 5), following TS 38.212 section 5.3.1, in
integer form. With c = ceil(log2 E), n1 = c - 1 when 8E <= 9·2^(c-1) and 16K < 9E, and
n1 = c otherwise. n2 = ceil(log2 8K). At the ports this gives N = 128 for AL 1, 256 for
AL 2 and 512 for every other case.

11.3 Rate matching mode
-----------------------

The mode is repetition when E >= N, puncturing when E < N and 16K <= 7E, and shortening
otherwise. For aggregation level 1 the switch lies between A = 23 (puncturing) and
A = 24 (shortening) and for level 2 between A = 70 and 71. Level 4 would switch at
A = 166, beyond the largest payload, so it always punctures. Levels 8 and 16 repeat,
level 16 beyond 3N.

11.4 Sub-block interleaver
--------------------------

J(m) = P(floor(32m/N))·(N/32) + (m mod N/32) for m = 0 to N-1, with the 32-entry
pattern P below (TS 38.212 section 5.4.1.1).

::

    P = 0 1 2 4 3 5 6 7 8 16 9 17 10 18 11 19 12 20 13 21 14 22 15 23 24 25 26 28 27 29 30 31

11.5 Frozen set
---------------

Positions are excluded from the information set as follows (TS 38.212 section 5.3.1.2).

- Puncturing: J(m) for m = 0 to N-E-1, and positions 0 to T-1, where
  T = ceil((3N - 2E)/4) when 4E >= 3N and T = ceil((9N - 4E)/16) otherwise.
- Shortening: J(m) for m = E to N-1.
- Repetition: none.

The information set is the K positions below N, not excluded, that come last in the
reliability sequence of TS 38.212 Table 5.3.1.2-1 restricted to positions below N
(the sequence lists positions in ascending reliability). Every other position is frozen
to zero. The information positions in ascending order are i_0 < i_1 < ... < i_{K-1},
and information leaf i_k has information index k.

11.6 Interleaver pattern
------------------------

The pattern is the distributed-CRC interleaver of TS 38.212 section 5.3.1.1 with
I_IL = 1. From the 164-entry table Pi_max of that section, the entries not below 164-K
are taken in table order, and each is reduced by 164-K, giving Pi(0) to Pi(K-1).
Information index k carries bit c_{Pi(k)} of the CRC-attached block c_0 .. c_{K-1} =
a_0 .. a_{A-1}, p_0 .. p_23. Pi(k) < A is payload bit Pi(k). Pi(k) >= A is parity
bit j = Pi(k) - A.

11.7 CRC
--------

The CRC is CRC24C, g(x) = x^24 + x^23 + x^21 + x^20 + x^17 + x^15 + x^13 + x^12 + x^8
+ x^4 + x^2 + x + 1. The row r(e) is the 24-bit vector whose element j (0 to 23) is the
coefficient of x^(23-j) in x^e mod g(x). Payload bit a_i contributes r(A + 23 - i), so
the parity bits of a payload are p_j = element j of the sum (XOR) of r(A + 23 - i) over
every i with a_i = 1, plus the initial value. The initial value is the sum of r(e) for
e = A + 24 to A + 47 for PDCCH (the 24 leading ones of TS 38.212 section 7.3.2) and zero
for PBCH.

On the channel, PDCCH parity bits p_j for j >= 8 are XORed with bit 15 - (j - 8) of the
16-bit RNTI (its most significant bit first). PBCH parity bits are not masked.

11.8 Rate recovery
------------------

Rate recovery builds N channel LLRs from the E soft bits in two steps.

1. y_m for m = 0 to N-1. Repetition: y_m is the sum of every e_k with k mod N = m, in
   ascending k, saturated to -127 to +127 after each addition. Puncturing: y_m = 0 for
   m < N - E and y_m = e_{m-N+E} otherwise. Shortening: y_m = e_m for m < E and
   y_m = +127 otherwise.
2. The channel LLR of codeword position J(m) is lambda[J(m)] = y_m.

11.9 Decoding tree
------------------

The decoder walks the tree of the code d = u·G_N, G_N the n-th Kronecker power of
[[1, 0], [1, 1]]. Node (s, t) at stage s (0 to n) covers leaves t·2^s to
(t+1)·2^s - 1. Its LLR vector alpha has 2^s elements and its partial-sum vector beta has
2^s bits. The root (n, 0) has alpha = lambda. For a node of stage s >= 1 with
h = 2^(s-1), the children's LLRs and the node's partial sums are given below, for
x = 0 to h-1.

- Left child (s-1, 2t): alpha_L[x] = f(alpha[x], alpha[x+h]).
- Right child (s-1, 2t+1): alpha_R[x] = g(alpha[x], alpha[x+h], beta_L[x]).
- Partial sums: beta[x] = beta_L[x] XOR beta_R[x] and beta[x+h] = beta_R[x].

All LLRs are integers from -127 to +127. The two functions are listed below.

- f(a, b) = -min(\|a\|, \|b\|) when exactly one of a and b is negative, else
  +min(\|a\|, \|b\|).
- g(a, b, 0) = sat(b + a) and g(a, b, 1) = sat(b - a), where sat limits to -127..+127.

The hard decision of an LLR is hd(a) = 1 when a < 0, else 0.

The tree is walked depth first, left child before right child. At each node the first
rule below that applies is used.

1. Rate-0 node: every leaf of the node is frozen (this includes a frozen leaf).
2. Rate-1 node: 1 <= s <= 4 and every leaf of the node is an information leaf that
   carries a payload bit (no parity bit).
3. Leaf (s = 0), an information leaf carrying a payload or a parity bit.
4. Otherwise the node is split as above.

11.10 Paths and lanes
---------------------

The decoder keeps up to L paths in lanes 0 to L-1. A path holds its own LLR and
partial-sum vectors, a path metric PM (16 bits, unsigned), a survivor mask M (32 bits,
one per RNTI entry), a CRC accumulator C (24 bits) and payload bits B[0..A-1]. The
decode starts with one live path in lane 0, with PM = 0, C = the initial value of
section 11.7, B = 0, and M = the hypothesis's RNTI set (section 7.2) for PDCCH or
M = 1 for PBCH.

Path metrics cannot overflow, because their sum is at most 512·127 < 2^16.

11.11 Rate-0 node
-----------------

Every live path adds the sum of \|alpha[x]\| over the elements of the node's alpha that
are negative, and sets the node's beta to zero.

11.12 Information leaf and selection
------------------------------------

At an information leaf with LLR a, every live path in lane l gives two candidates, bit
b = 0 and b = 1, with candidate index 2l + b and metric PM + \|a\| when b differs from
hd(a), and PM otherwise.

With S live lanes, the first min(2S, L) candidates in the order of ascending metric,
ties going to the lower candidate index, are kept. Lanes are then assigned as follows.

- When both candidates of lane l are kept, the candidate with b = 0 stays in lane l and
  the candidate with b = 1 is a clone.
- When one candidate of lane l is kept, it stays in lane l.
- When none is kept, lane l becomes free.
- Clones, taken in ascending order of their parent's lane, move into the free lanes in
  ascending order. The free lanes are the lanes below L that were not live and the
  lanes freed by this selection.

A clone copies its parent's whole path and then takes its own bit and metric. The
kept candidate's bit is the leaf's decided bit u, and the leaf's beta is u.

After the selection, each path handles its bit. A payload bit i = Pi(k) sets B[i] = u
and, when u = 1, adds r(A + 23 - i) to C. A parity bit j is checked (section 11.13).

The selection always keeps min(2S, L) paths, so the number of live paths after the
q-th selection of a decode (information leaves and rate-1 fork steps counted together)
is exactly min(2^q, L).

11.13 Parity check and early termination
----------------------------------------

At parity bit j, each path compares its decided bit u with the expected bit C[j]. For
PBCH, and for PDCCH with j < 8, the path fails when u differs from C[j]. For PDCCH with
j >= 8, the mask keeps the entries e for which C[j] XOR bit 15-(j-8) of RNTI[e].VALUE
equals u, and the path fails when no entry is left. A failing path has M = 0 (for PBCH
and j < 8, M is cleared).

A path with M = 0 is flagged. It stays live, competes in later selections like any
other path and passes M = 0 to its clones, but it can never be reported. When every
live path is flagged after a check, the decode ends at once and every member of the
hypothesis gets NOT_FOUND. The test is made after parity checks only, so a selection
that keeps only flagged paths at a payload leaf or fork step ends the decode at the next
parity bit.

Keeping flagged paths is what keeps the false-alarm rate of noise near L·2^-24. If a
failing path were removed, the selection would keep both children of every surviving
path whenever 2S <= L, one child of each would always match the next parity bit, and
noise would pass the CRC.

For every K of the block, each parity bit comes after every payload bit it depends on
in the order of information indices, so a path that carries the transmitted bits passes
every check.

11.14 Rate-1 node
-----------------

Each live path takes beta[x] = hd(alpha[x]) for the node's 2^s LLRs. Its fork positions
are the first F = min(L-1, 2^s) positions x in the order of ascending \|alpha[x]\|, ties
going to the lower x. A clone has its parent's alpha, so it has its parent's fork
positions.

Then F fork steps follow. In step q every live path in lane l gives two candidates:
b = 0 keeps beta, with metric PM, and b = 1 flips beta at its q-th fork position, with
metric PM + \|alpha\| at that position. The candidate index is 2l + b, and the selection
and lane assignment are those of section 11.12.

After the last step, the node's information bits are u = beta·G_s (G_s the s-th
Kronecker power, so u[x] for leaf t·2^s + x), and each is handled as a payload bit in
section 11.12. The node's partial sums are beta. With L = 1 there is no fork step.

11.15 Final selection
---------------------

After the last leaf, the result of each member descriptor with RNTI list r is taken from
the live paths whose mask M has an enabled entry of list r. The winner is the one with
the lowest PM, ties going to the lower lane. The record is FOUND with B as payload, PM
as metric and, as ``RNTI_ENTRY``, the lowest entry of list r left in the winner's mask.
When no path qualifies the record is NOT_FOUND.

For PBCH the winner is the live path with M = 1 and the lowest PM, ties going to the
lower lane, and the record is FOUND when there is one.

12 Invariants and bounds
========================

The following hold in every decode and every job.

- The number of live paths after the q-th selection of a decode is exactly min(2^q, L).
- No row of LLRs or partial sums is written while two live paths reference it. Paths
  share rows by reference, and every write goes to rows referenced by the writing path
  alone.
- A record is FOUND only if its winning path passed every parity check under an enabled
  entry of the descriptor's list (an entry of its mask).
- Each descriptor of a job yields exactly one record.

The bounds below hold while the output stream is ready, counted from the cycle in which
the job takes the buffer.

- A hypothesis with N = 512, L = 8 and A = 140 takes at most 2,400 cycles, rate
  recovery included. For a job of one such descriptor, this is counted from the cycle
  the job takes the buffer to the acceptance of the record's last beat, both cycles
  counted. In a job of several, the last beats of two records of such hypotheses that
  are adjacent on the output stream are at most 2,400 cycles apart.
- The record of descriptor i is complete within 2,400·H + 16·(i + 1) + 200 cycles,
  where H is the number of hypotheses decoded whose first member is at index i or below.
- A job of 48 decoded hypotheses of the kind above ends within 120,000 cycles.

13 Requests on one resource
===========================

The outcome wherever two requests meet on one address or resource is listed below.

====================================================  ===========================================
Requests                                              Outcome
====================================================  ===========================================
Write to a locked register while a job runs           ``pslverr``, no effect
START while a job runs                                ``pslverr``, no effect, no CONFIG_ERR
START with an invalid configuration                   ``pslverr``, CONFIG_ERR set, no job
DESC_PUSH with 48 descriptors queued                  ``pslverr``, no effect
Stream beat while a CORESET is loaded and unused      held off (``s_axis_tready`` low)
Stream beat while a job holds the buffer              held off until the job ends
Stream beyond 32 CCEs                                 accepted and dropped, STREAM_ERR set
START before the stream or during it                  the job waits for ``s_axis_tlast``
DISCARD while nothing is loaded                       no effect, no error
DISCARD in the cycle a TLAST beat is taken            no effect, the new CORESET stays loaded
W1C write and a new event on one bit in one cycle     the bit stays set
Two enabled entries with one value in one list        the lower entry is reported
Two paths passing under one entry                     the path with the lower metric wins
Two descriptors of one hypothesis, different lists    one decode, each record has its own list
Overlapping candidates (AL 16 containing AL 8)        separate hypotheses, each can be FOUND
Reset during a job                                    job, queue, table and records abandoned
Core macro read and store read in one cycle           core served, store read waits (section 1.1)
====================================================  ===========================================
