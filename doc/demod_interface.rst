.. ----------------------------------------------------------------------------
.. demod_interface.rst : PDCCH demodulator interface and algorithm
.. ----------------------------------------------------------------------------

##############################################
Heifer-SCL PDCCH demodulator specification
##############################################

1 Design
========

The PDCCH demodulator (``hfs_demod_top``) turns the received resource elements (REs)
of one CORESET into the soft bits that the Heifer-SCL decoder takes. It estimates the
channel of every receive antenna from the PDCCH DMRS, combines up to four antennas by
maximum-ratio combining (MRC), estimates the noise variance, and keeps one combined
value per data RE in a store. Software then asks for images. An image is the
CORESET's soft bits for one aggregation level and one scrambling sequence, laid out in
the decoder's CCE slots of 108 LLRs, so the decoder can run one job per image with
that level's candidates. The output stream has exactly the decoder's input format, and
the block is usable without the decoder.

The block follows 3GPP TS 38.211, "NR; Physical channels and modulation", sections
5.2.1 (Gold sequence), 7.3.2 (PDCCH) and 7.4.1.3 (PDCCH DMRS). Every arithmetic step is
fixed by section 10, so a bit-true model reproduces every LLR of every image and every
measurement register.

Images exist because each PDCCH is scrambled from its own bit 0 and mapped over the
REGs of its own candidate, so a CCE's soft bits depend on the candidate that holds
it. Every candidate of level L starts at a multiple of L, so candidates of one level
never overlap, and one image per level places each of them where the decoder reads
it. A decoder job that mixes aggregation levels is correct only on soft bits placed
per CCE, because each level needs its own image.

A load and the images of one CORESET never overlap, because the data store has one
port. The decoder's interface specification gives the decoder's side of the stream.

2 Ports
=======

The block has one clock and one synchronous reset. Every port is sampled on the rising
edge of ``clk``. The ports are listed below.

=====================  =====  ======  ===================================================
Signal                 Dir    Width   Description
=====================  =====  ======  ===================================================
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
``s_axis_tdata``       in     64      two received REs a beat
``s_axis_tvalid``      in     1       input valid
``s_axis_tready``      out    1       input ready
``s_axis_tlast``       in     1       last beat of a CORESET
``m_axis_tdata``       out    48      eight 6-bit LLRs a beat
``m_axis_tvalid``      out    1       output valid
``m_axis_tready``      in     1       output ready
``m_axis_tlast``       out    1       last beat of an image
``irq``                out    1       interrupt, level, active high
=====================  =====  ======  ===================================================

The block has no parameters.

3 APB4 access
=============

The slave inserts no wait states. ``pready`` is high in every access phase while
``rst_n`` is high, so every transfer completes in the cycle after its setup phase. A
write takes effect in the cycle after its access phase. ``pprot`` is ignored.

A transfer ends with ``pslverr`` high, and has no effect other than the status bit
named, in the cases below.

- The address is not in the register map of section 4.
- A write has ``pstrb`` other than 4'b1111.
- A write to a read-only register.
- A write to ``CTRL`` with more than one command bit set.
- A write of ``CTRL.START`` that is refused (section 6.1). A refusal for the
  configuration also sets ``IRQ_STATUS.CONFIG_ERROR``.
- A write to ``IMAGE_CMD`` with a level other than 1, 2, 4, 8 or 16, or while eight
  commands wait. Both also set ``IRQ_STATUS.IMAGE_ERROR``.

A read of a write-only register returns zero with no error. A refused transfer returns
``prdata`` zero. ``pstrb`` is judged on writes only.

4 Registers
===========

4.1 Register map
----------------

The registers are listed below. Offsets are byte addresses within the 4 KiB window.
Access types are RO (read-only), RW (read-write), WO (write-only, reads zero) and W1C
(write one to clear). The configuration registers (0x020 to 0x038) can be written at
any time. START copies them into a shadow copy, and a load and all its images use
only the shadow.

===========  =====================  ======  ===========================================
Offset       Name                   Access  Description
===========  =====================  ======  ===========================================
0x000        ``ID``                 RO      block identifier, 0x4846444D
0x004        ``PARAM``              RO      build constants
0x008        ``CTRL``               WO      commands
0x00C        ``STATUS``             RO      block state
0x010        ``IRQ_STATUS``         W1C     interrupt causes
0x014        ``IRQ_ENABLE``         RW      interrupt enables
0x018        ``IMAGE_ID``           RW      scrambling identity of the next command
0x01C        ``IMAGE_CMD``          WO      queues an image command
0x020        ``MAP_LO``             RW      6-RB groups 0 to 31
0x024        ``MAP_HI``             RW      6-RB groups 32 to 44
0x028        ``CORESET``            RW      duration, symbol, mapping, antennas
0x02C        ``POSITION``           RW      CRB offset and slot
0x030        ``SCRAMBLE``           RW      DMRS identity and interleaver shift
0x034        ``DEMOD``              RW      smoothing window and LLR scale
0x038        ``FALLBACK``           RW      fallback noise variance
0x040        ``NOISE_ENERGY_LO``    RO      residual energy, bits 31:0
0x044        ``NOISE_ENERGY_HI``    RO      residual energy, bits 47:32
0x048        ``NOISE_WEIGHT``       RO      degrees of freedom of the residuals
0x04C        ``SIGNAL_POWER_LO``    RO      pilot energy, bits 31:0
0x050        ``SIGNAL_POWER_HI``    RO      pilot energy, bits 47:32
0x054        ``PILOT_COUNT``        RO      smoothed pilots in the energy
0x058        ``GAIN``               RO      LLR gain of the last good load
===========  =====================  ======  ===========================================

4.2 Fields
----------

The fields of each register are listed below. Bits not listed read zero and are
ignored on write. Configuration fields hold the value itself, not an encoding, so a
field can hold an illegal value, which START then refuses.

==================  =======  =====================  ===========  ======================================
Register            Bits     Field                  Reset        Description
==================  =======  =====================  ===========  ======================================
``PARAM``           3:0      ``QUEUE_DEPTH``        8            image command queue depth
``PARAM``           10:8     ``ANTENNAS``           4            most receive antennas
``PARAM``           21:16    ``CCE_DEPTH``          32           most CCEs in a CORESET
``CTRL``            0        ``START``              0            starts a load
``CTRL``            1        ``ABORT``              0            ends the load or the images
``STATUS``          0        ``LOADING``            0            a load is in progress
``STATUS``          1        ``READY``              0            the store holds a good load
``STATUS``          2        ``IMAGING``            0            an image packet is in progress
``STATUS``          3        ``DRAINING``           0            beats are dropped up to TLAST
``STATUS``          11:8     ``QUEUE_COUNT``        0            image commands waiting
``STATUS``          21:16    ``CCE_COUNT``          0            N_CCE of the shadow configuration
``IRQ_STATUS``      0        ``LOAD_DONE``          0            a load ended good and READY was set
``IRQ_STATUS``      1        ``IMAGE_DONE``         0            the last beat of an image was taken
``IRQ_STATUS``      2        ``CONFIG_ERROR``       0            START refused for its configuration
``IRQ_STATUS``      3        ``LENGTH_ERROR``       0            a load had the wrong number of beats
``IRQ_STATUS``      4        ``IMAGE_ERROR``        0            an image command was refused or dropped
``IRQ_STATUS``      5        ``NOISE_ZERO``         0            the residual energy used was zero
``IRQ_STATUS``      6        ``NOISE_FALLBACK``     0            the fallback variance was used
``IRQ_ENABLE``      6:0      as ``IRQ_STATUS``      0            enables of the seven causes
``IMAGE_ID``        15:0     ``N_ID``               0            n_ID of the scrambling sequence
``IMAGE_CMD``       4:0      ``LEVEL``              \-           aggregation level L
``IMAGE_CMD``       31:16    ``RNTI``               \-           n_RNTI of the scrambling sequence
``MAP_LO``          31:0     ``GROUPS``             0            bit g set: group g is in the CORESET
``MAP_HI``          12:0     ``GROUPS``             0            bit g set: group 32 + g is in it
``CORESET``         1:0      ``DURATION``           1            symbols, 1 to 3
``CORESET``         7:4      ``FIRST_SYMBOL``       0            first symbol in the slot
``CORESET``         8        ``EXTENDED_CP``        0            0: 14 symbols a slot, 1: 12
``CORESET``         12       ``INTERLEAVED``        0            0: non-interleaved, 1: interleaved
``CORESET``         18:16    ``BUNDLE_SIZE``        6            REG bundle size L_b
``CORESET``         22:20    ``INTERLEAVER_SIZE``   2            interleaver size R
``CORESET``         24       ``PRECODER_ALL``       0            0: same as REG bundle, 1: all
                                                                 contiguous RBs
``CORESET``         30:28    ``ANTENNAS``           1            receive antennas, 1 to 4
``POSITION``        8:0      ``CRB_OFFSET``         0            CRB index of group 0's first RB
``POSITION``        25:16    ``SLOT``               0            slot number n_s in the frame
``SCRAMBLE``        15:0     ``DMRS_ID``            0            DMRS scrambling identity N_ID
``SCRAMBLE``        25:16    ``SHIFT``              0            interleaver shift n_shift, 0 to 1007
``DEMOD``           2:0      ``WINDOW``             1            smoothing window W, 1, 3 or 5
``DEMOD``           15:8     ``LLR_SCALE``          16           LLR scale, unsigned, 4 fraction bits
``FALLBACK``        31:0     ``VARIANCE``           0            noise variance in input units squared
``NOISE_ENERGY_*``  47:0     ``ENERGY``             0            E of section 10.8
``NOISE_WEIGHT``    23:0     ``WEIGHT``             0            Q of section 10.8
``SIGNAL_POWER_*``  47:0     ``POWER``              0            P of section 10.8
``PILOT_COUNT``     11:0     ``COUNT``              0            3 x N_RB x antennas
``GAIN``            15:0     ``MANTISSA``           0            g of section 10.9
``GAIN``            22:16    ``SHIFT``              0            k of section 10.9, two's complement
==================  =======  =====================  ===========  ======================================

Group g of the map is CORESET RBs 6g to 6g + 5 counted from ``CRB_OFFSET``, the group
map of TS 38.331 frequencyDomainResources with group 0 in bit 0. The CRB offset is the
common resource block index of the first RB of group 0 relative to the DMRS reference
point (zero for CORESET 0, whose reference is its own lowest RB).

``irq`` is driven from a register. Reset clears it, and at every clock edge out of
reset it is loaded with one when a bit of ``IRQ_STATUS`` and the same bit of
``IRQ_ENABLE`` are both one, and with zero otherwise. It therefore follows a change of
either register one cycle later. The output is gated by ``rst_n``, so it is low
throughout reset.

The measurement registers (0x040 to 0x058) are written when a load ends good, in the
cycle in which ``READY`` is set, and hold their values until the next good load. Their
48-bit values are read as two registers, with no snapshot between the two reads, so
software reads them while no load runs. The estimates they allow are

- noise variance σ² = 2048 × ENERGY / WEIGHT in input units squared, and
- mean energy of the smoothed pilots = POWER / COUNT, which is 2 abs(h)² in input units
  squared, because the LS estimates carry a factor √2 (section 10.3).

5 Input stream
==============

5.1 Beat layout
---------------

A load is one AXI4-Stream packet. Each beat carries two REs. RE 0 of the beat is in
``s_axis_tdata[31:0]`` and RE 1 in ``s_axis_tdata[63:32]``. Each RE holds its
in-phase part as a 16-bit two's-complement value in the low half and its quadrature
part in the high half.

5.2 Order
---------

The REs come in REG order, which TS 38.211 section 7.3.2.2 numbers time first. The
loops are, from the outermost:

1. CORESET RB n from 0 to N_RB - 1, in increasing frequency, over the RBs of the set
   groups only.
2. CORESET symbol l from 0 to duration - 1.
3. Antenna a from 0 to antennas - 1.
4. Subcarrier k from 0 to 11, two a beat, so beat 6m + j carries subcarriers 2j and
   2j + 1 of its (RB, symbol, antenna) group m.

A load is therefore exactly B = 6 × N_RB × duration × antennas beats, and
``s_axis_tlast`` must be on the last of them. Subcarriers 1, 5 and 9 carry the DMRS,
and the other nine are data REs.

5.3 Ready rule
--------------

``s_axis_tready`` is low while ``rst_n`` is low and while no load is in progress, so
no beat is taken before a configuration exists. From the cycle after an accepted
START until the load's last beat (section 6.2), ``s_axis_tready`` may be low for flow
control, and the load time of section 11 bounds the stalls. While ``STATUS.DRAINING``
is one, ``s_axis_tready`` is high in every cycle. After an ABORT in mid-load it may
still be low in the first cycle after the access phase (section 6.4).

6 Loads
=======

6.1 START
---------

A write of ``CTRL.START`` is refused with ``pslverr`` in the cases below, checked in
this order.

1. A load is in progress (``LOADING``), an image is in progress (``IMAGING``) or an
   image command waits (``QUEUE_COUNT`` above zero). ``CONFIG_ERROR`` is not set.
2. The configuration is illegal (section 10.1). ``CONFIG_ERROR`` is set.

An accepted START copies the configuration registers into the shadow, clears
``READY``, sets ``LOADING`` and ``CCE_COUNT``, and starts the load. ``READY`` may have
been set by an earlier load, whose images are then no longer available.

6.2 Normal end
--------------

The intake counts the beats. The beat with ``s_axis_tlast`` that is beat B ends the
input of a good load, and ``s_axis_tready`` is low from the next cycle. The load then
finishes the estimation of its last RBs and the gain (section 10.9). In one cycle it
clears ``LOADING``, sets ``READY``, sets ``LOAD_DONE``, sets ``NOISE_ZERO`` and
``NOISE_FALLBACK`` where they apply, and writes the measurement registers.

``READY`` is a state bit. It is cleared only by an accepted START, by ABORT and by
reset, so clearing ``LOAD_DONE`` never stops an image.

6.3 Length errors
-----------------

A load whose length is wrong sets ``LENGTH_ERROR`` and never sets ``READY``.

- A beat with ``s_axis_tlast`` before beat B (an early TLAST) ends the load in the
  cycle it is taken. ``s_axis_tready`` is low from the next cycle, and ``LOADING``
  clears within two cycles.
- Beat B without ``s_axis_tlast`` (a missing TLAST) sets ``DRAINING``. Every later beat
  is taken and dropped, up to and including the next beat with ``s_axis_tlast``, which
  clears ``LOADING`` and ``DRAINING``.

In both cases ``LENGTH_ERROR`` is set within two cycles of the offending beat, and
every command that waits in the queue then, or is queued in those cycles, is dropped
with ``IMAGE_ERROR``. The store contents are then undefined.

6.4 ABORT
---------

The effect of ``CTRL.ABORT`` depends on the state in the cycle of its access phase, as
listed below. ABORT is never refused and sets no status bit.

=================================================  ===============================================
State                                              Effect
=================================================  ===============================================
Load in progress, no beat taken yet                ``LOADING`` clears, ``s_axis_tready`` is low
                                                   from the next cycle, the queue is emptied
Beats of a load taken, none with ``s_axis_tlast``  every beat taken from the next cycle on is
                                                   dropped, up to the one with ``s_axis_tlast``,
                                                   which clears ``LOADING`` and ``DRAINING``, and
                                                   the queue is emptied. Unless that beat is taken
                                                   in the first cycle after the access phase,
                                                   ``DRAINING`` is one from the second cycle up
                                                   to it
Last beat of a load taken, ``READY`` not yet set   ``LOADING`` clears, ``READY`` is never set for
                                                   this load, and the queue is emptied
Load draining (``DRAINING``)                       none
``READY`` set                                      ``READY`` clears and the queue is emptied. An
                                                   image in progress finishes its packet and sets
                                                   ``IMAGE_DONE``
Idle                                               none
=================================================  ===============================================

Commands removed by ABORT are dropped without ``IMAGE_ERROR``. A load that was aborted
never sets ``READY``, ``LOAD_DONE``, ``NOISE_ZERO``, ``NOISE_FALLBACK`` or the
measurement registers.

7 Images
========

7.1 Commands
------------

An image command names the aggregation level L and the scrambling identities n_RNTI
and n_ID. Software writes n_ID to ``IMAGE_ID`` and then writes ``IMAGE_CMD`` with L and
n_RNTI. ``IMAGE_ID`` keeps its value, so a series of commands with one n_ID needs one
write of it. A write to ``IMAGE_CMD`` is judged in the order below against the state
in the cycle of its access phase.

1. L is not 1, 2, 4, 8 or 16: refused with ``pslverr`` and ``IMAGE_ERROR``.
2. Eight commands wait: refused with ``pslverr`` and ``IMAGE_ERROR``.
3. No load is in progress and ``READY`` is clear, or the load in progress has failed
   (an ABORT or a length error has ended it, and ``LOADING`` has not yet cleared or it
   is draining): dropped with ``IMAGE_ERROR``, with no ``pslverr``.
4. floor(N_CCE / L) is zero for the shadow's N_CCE: dropped with ``IMAGE_ERROR``, with
   no ``pslverr``.
5. Otherwise the command joins the queue.

Commands leave the queue in order, one at a time. The head command starts its image
when ``READY`` is set and no image is in progress, and it leaves the queue when its
image starts. A command queued during a load therefore waits for ``READY``. A
command's image always uses the shadow configuration and gain of the load that
``READY`` belongs to.

7.2 Packet
----------

Each image is one packet of ceil(108 × N_CCE / 8) beats on the output stream. Beat b
carries LLRs 8b to 8b + 7 of the packet, with LLR 8b + m in
``m_axis_tdata[6m+5:6m]`` as a 6-bit two's-complement value from -31 to 31. A positive
LLR favours bit 0. ``m_axis_tlast`` is high on the last beat of the packet, and low
whenever ``m_axis_tvalid`` is low.

CCE slot j of the packet is LLRs 108j to 108j + 107. For every candidate c from 0 to
floor(N_CCE / L) - 1, slots cL to cL + L - 1 hold the candidate's 108L soft bits in
order, LLR 108cL + i being soft bit i of candidate c (section 10.12). Slots past the
last whole candidate and the padding LLRs of the last beat are zero. The decoder,
given the packet, sets its ``CCE_COUNT`` to N_CCE.

The image sets ``IMAGE_DONE`` in the cycle in which its last beat is taken.
``m_axis_tvalid`` never falls while a beat waits, and the beat does not change until it
is taken.

8 Requests that meet
====================

Requests that meet on one resource in one cycle resolve as listed below.

==================================================  =========================================
Requests in the same cycle                          Outcome
==================================================  =========================================
W1C write of a status bit and a new event of it     the bit is set
Accepted START and an input beat                    the beat is not taken (``s_axis_tready``
                                                    is low in that cycle)
ABORT and a beat of a load                          the beat is taken first, then ABORT acts on
                                                    the state after it (``DRAINING`` after the
                                                    first beat, no ``READY`` and an emptied
                                                    queue after the last). A beat that makes a
                                                    length error sets ``LENGTH_ERROR``, and the
                                                    commands that ABORT empties are dropped
                                                    without ``IMAGE_ERROR``
ABORT and the cycle in which ``READY`` would set    ``READY`` stays clear
``IMAGE_CMD`` write as ``READY`` sets               the command is judged as during the load
                                                    and queued, then runs
``IMAGE_CMD`` write and a length error              the command is judged as during the load,
                                                    queued, and dropped with the others
ABORT as ``LENGTH_ERROR`` sets                      the waiting commands are dropped with
                                                    ``IMAGE_ERROR``
``IMAGE_CMD`` write and an image start              the started command leaves the queue first,
                                                    so a full queue accepts the write
Configuration write and START in one access         impossible, one register per access
==================================================  =========================================

9 Reset
=======

``rst_n`` resets every unit, and one cycle low is a full reset. While it is low,
``s_axis_tready``, ``m_axis_tvalid`` and ``pready`` are low, and ``irq`` is low as
section 4.2 states. Reset clears ``READY``, empties the command queue, clears every
status bit, measurement register and the shadow, and sets every configuration register
to its reset value. All three ports work normally in the first cycle after ``rst_n``
rises: an APB transfer completes, and the block is idle, so no input beat is taken and
no output beat is offered until a START.

A reset in the middle of a load leaves the rest of its packet at the RE source, where
the next load would take it. A reset in the middle of an image leaves a downstream
decoder with part of a packet, which the next image would extend. A system therefore
resets the RE source, the demodulator and the decoder together.

10 Algorithm
============

All values are integers. ``>>`` is an arithmetic shift right (a floor division by a
power of two), sat(x, a) clamps x to the range -a to a, and abs(x) is the absolute value.

10.1 Configuration
------------------

With G the number of set groups and D the duration, the CORESET has N_RB = 6G RBs,
N_REG = 6GD REGs and N_CCE = GD CCEs. START is refused for the configuration when any
of the conditions below holds.

- G is zero, or GD is above 32.
- D is not 1, 2 or 3.
- ``FIRST_SYMBOL`` + D is above 14 (normal cyclic prefix) or 12 (extended).
- ``ANTENNAS`` is not 1 to 4.
- ``WINDOW`` is not 1, 3 or 5.
- Non-interleaved and L_b is not 6.
- Interleaved and L_b is not 2 or 6 (D of 1 or 2) or not 3 or 6 (D of 3), or R is not
  2, 3 or 6, or N_REG is not a multiple of L_b × R, or ``SHIFT`` is above 1007.

``SLOT``, ``CRB_OFFSET``, ``DMRS_ID``, ``LLR_SCALE`` and ``FALLBACK`` take any value.
When non-interleaved, R and ``SHIFT`` are ignored.

CORESET RB n (0 to N_RB - 1) is RB j of the n-th set group in increasing order, with
group g, so its CRB index is c(n) = ``CRB_OFFSET`` + 6g + j. REG r = nD + l is RB n at
CORESET symbol l. REG bundle b is REGs bL_b to bL_b + L_b - 1, that is CORESET RBs
bL_b/D to (b + 1)L_b/D - 1 over every symbol. Because L_b/D divides 6, a bundle never
spans two groups.

10.2 DMRS
---------

c(i) is the Gold sequence of TS 38.211 section 5.2.1 with N_C = 1600:
x1(0) = 1, x1(1..30) = 0, x1(i + 31) = x1(i + 3) ⊕ x1(i), x2(0..30) the bits of
c_init with bit 0 first, x2(i + 31) = x2(i + 3) ⊕ x2(i + 2) ⊕ x2(i + 1) ⊕ x2(i), and
c(i) = x1(i + 1600) ⊕ x2(i + 1600).

Symbol l of the CORESET is symbol s = ``FIRST_SYMBOL`` + l of the slot, and its DMRS
uses c_init = (2^17 × (N_symb × n_s + s + 1) × (2 N_ID + 1) + 2 N_ID) mod 2^31, with
N_symb of 14 or 12, n_s = ``SLOT`` and N_ID = ``DMRS_ID``. The pilot on subcarrier
4k' + 1 (k' of 0, 1 or 2) of CORESET RB n is pilot m = 3c(n) + k' of the sequence, with
signs a = 1 - 2c(2m) and b = 1 - 2c(2m + 1), so the pilot symbol is (a + jb)/√2.

10.3 LS estimate
----------------

For the received pilot y = y_I + j y_Q of antenna a, RB n, symbol l and pilot k', the
LS estimate is

- e_I = a·y_I + b·y_Q
- e_Q = a·y_Q - b·y_I

which is √2 times y divided by the pilot symbol, and fits 18 bits.

10.4 Time sum and regions
-------------------------

For every antenna and pilot p, T_p is the sum of e over the D symbols (19 bits).

A region is a set of CORESET RBs that share one precoder. With ``PRECODER_ALL`` zero a
region is one REG bundle. With ``PRECODER_ALL`` one a region is one run of set groups
with no clear group between them. The pilots of a region, in increasing subcarrier,
are numbered q = 0 to 3N - 1 for a region of N RBs.

10.5 Smoothing
--------------

With h = (W - 1)/2, the window of pilot q is the pilots q - h to q + h of its region
that exist, c of them (1 to W). S_q is the sum of T over the window (21 bits), and
n_q = D × c is the number of LS estimates in it (1 to 15). The smoothed estimate is

  ĥ_q = (S_q × R(n_q) + 2^15) >> 16

for the in-phase and the quadrature part alike, with the reciprocals R(n) of the
table below. ĥ fits 18 bits.

=====  =======  =====  =======  =====  =======  =====  =======
n      R(n)     n      R(n)     n      R(n)     n      R(n)
=====  =======  =====  =======  =====  =======  =====  =======
1      65536    4      16384    8      8192     12     5461
2      32768    5      13107    9      7282     15     4369
3      21845    6      10923    10     6554
=====  =======  =====  =======  =====  =======  =====  =======

Other n never occur. R(n) is 65536/n rounded to the nearest integer.

10.6 Interpolation
------------------

Data subcarrier k of an RB takes the channel estimate h_k from the two nearest smoothed
pilots of its region, weighted in quarters, as listed below. P0, P1 and P2 are the
RB's pilots on subcarriers 1, 5 and 9, P2⁻ is pilot 2 of the RB below it in the
region, and P0⁺ is pilot 0 of the RB above it in the region.

==========  ========================  ============================================
Subcarrier  Estimate                  At a region edge
==========  ========================  ============================================
0           (P2⁻ + 3 P0 + 2) >> 2     P0, when the RB is the lowest of its region
2           (3 P0 + P1 + 2) >> 2
3           (2 P0 + 2 P1 + 2) >> 2
4           (P0 + 3 P1 + 2) >> 2
6           (3 P1 + P2 + 2) >> 2
7           (2 P1 + 2 P2 + 2) >> 2
8           (P1 + 3 P2 + 2) >> 2
10          (3 P2 + P0⁺ + 2) >> 2     P2, when the RB is the highest of its region
11          (2 P2 + 2 P0⁺ + 2) >> 2   P2, when the RB is the highest of its region
==========  ========================  ============================================

Each part is computed alike. The estimates are the same for every symbol of the RB.

10.7 Combining and block exponent
---------------------------------

For data RE k of RB n at symbol l, with y_a the received RE and h_a the estimate of
antenna a,

- z_I = Σ_a (h_I·y_I + h_Q·y_Q)
- z_Q = Σ_a (h_I·y_Q - h_Q·y_I)

so z = Σ_a conj(h_a)·y_a, which fits 37 bits.

The exponent is kept per REG rather than per RB. A REG is then written as soon as its
antennas are combined, with no buffer for the other symbols of its RB, and the
mantissas are at least as precise as with one exponent for the RB.

The nine data REs of REG r (RB n, symbol l), in increasing subcarrier, give 18 parts
v. The REG's exponent x is the smallest value from 0 to 15 for which
abs(v) >> (12 + x) is at most 63 for all 18 parts, or 15 when there is none. Each part
is kept as the 7-bit mantissa

  μ = sign(v) × min(63, abs(v) >> (12 + x))

which is symmetric about zero.

10.8 Noise, weight and signal power
-----------------------------------

Sums run over every antenna, every pilot p of the CORESET and, for E, every symbol l.

- E = Σ abs(e_l,p - ĥ_p)², the residual energy of the per-symbol LS estimates against the
  smoothed estimate of their pilot (48 bits).
- Q = Σ D × w(n_p), the degrees of freedom in units of 1/4096 (24 bits), with the
  weights of the table below, w(n) being 4096(1 - 1/n) rounded to the nearest integer.
- P = Σ abs(ĥ_p)², the energy of the smoothed pilots (48 bits).

=====  =====  =====  =====  =====  =====  =====  =====
n      w(n)   n      w(n)   n      w(n)   n      w(n)
=====  =====  =====  =====  =====  =====  =====  =====
1      0      4      3072   8      3584   12     3755
2      2048   5      3277   9      3641   15     3823
3      2731   6      3413   10     3686
=====  =====  =====  =====  =====  =====  =====  =====

abs(v)² is v_I² + v_Q². The noise variance is σ² = 2048 × E / Q, because each residual
has expected energy 2σ²(1 - 1/n).

The sums take every pilot position of the CORESET. With ``PRECODER_ALL`` zero a
transmitter may send the DMRS only in the bundles that carry a PDCCH, and the pilots of
the other bundles then hold noise alone. Their residuals have the same expected energy,
so σ² stays unbiased, but P then counts them as pilots of zero power.

Q is zero exactly when D is 1 and W is 1. The load then uses E' = ``FALLBACK`` and
Q' = 2048, so that σ² is the fallback value, and sets ``NOISE_FALLBACK``. Otherwise it
uses E' = E and Q' = Q. The registers report E, Q and P as measured in either case.

10.9 Gain
---------

The gain is kept as a 16-bit mantissa g and a shift k (-15 to 63), computed once per
load by a shift-subtract divider as follows, with N = ``LLR_SCALE`` × Q'.

- If E' is zero, g = 65535 and k = 0, and ``NOISE_ZERO`` is set. Every non-zero
  mantissa then gives a saturated LLR. This rule comes first, so it holds for a zero
  ``LLR_SCALE`` too, and with ``FALLBACK`` zero in the fallback case both
  ``NOISE_FALLBACK`` and ``NOISE_ZERO`` are set.
- Otherwise, if N is zero, g = 0 and k = 0, so every LLR is zero.
- Otherwise t is the one integer for which g = floor(N × 2^t / E') lies in 2^15 to
  2^16 - 1, and k = t + 2.

With this gain the LLR of section 10.10 is ``LLR_SCALE``/16 times the max-log LLR
2·Re(z)/σ² of a matched-filter output, because z carries the factor 2 of the √2
scaled estimates.

10.10 LLR
---------

Part μ of REG r with exponent x gives the product p = μ × g and the shift s = k - x.
The LLR before descrambling is

- sat(p × 2^(-s), 31) when s is zero or less, and
- sat(sign(p) × ((abs(p) + 2^(s-1)) >> s), 31) when s is positive,

which rounds halves away from zero, so equal magnitudes of either sign give equal
magnitudes.

10.11 Bundle owners
-------------------

With N_B = N_REG / L_b bundles, the interleaver of TS 38.211 section 7.3.2.2 is
f(x) = x when non-interleaved. When interleaved, with C = N_REG / (L_b R),
x = cR + r for r from 0 to R - 1 and c from 0 to C - 1, and

  f(x) = (rC + c + n_shift) mod N_B.

CCE j holds bundles f(6j/L_b) to f(6j/L_b + 6/L_b - 1), so bundle f(x) belongs to CCE
floor(x L_b / 6). n_shift is ``SHIFT`` (0 to 1007) and may exceed N_B, so the
modulo is a true remainder.

10.12 Candidate order
---------------------

Candidate c of level L holds CCEs cL to cL + L - 1. Its 54L data REs are taken in
increasing subcarrier first and symbol second, as TS 38.211 section 7.3.2.5 maps the
PDCCH symbols: for l from 0 to D - 1, for every bundle of the candidate in increasing
bundle index, for every RB n of the bundle in increasing order, the nine data REs of
REG nD + l in increasing subcarrier. Data RE i of the candidate in this order gives
soft bits 2i (from its in-phase part) and 2i + 1 (from its quadrature part).

10.13 Descrambling
------------------

Soft bit i of every candidate is negated when d(i) is 1, where d is the Gold sequence
of section 10.2 with c_init = (n_RNTI × 2^16 + n_ID) mod 2^31, started again from
d(0) at each candidate. Negation follows the saturation, so it gives -31 to 31.

11 Timing
=========

The figures below hold with ``s_axis_tvalid`` high in every cycle of a load and
``m_axis_tready`` high in every cycle of an image, and are measured in test.

======================================================  ========================
Interval                                                Limit
======================================================  ========================
Accepted START to the last beat of a load of B beats    at most B + 160 cycles
Last beat of a good load to ``READY``                   at most 256 cycles
Image command to the last beat of a 32-CCE image        at most 480 cycles
======================================================  ========================

An image whose command was queued before ``READY`` is timed from ``READY``.

12 Memories
===========

The memories are listed below. The RAM wrappers select the macros, and their
simulation models are part of the testbench.

=============  ===================================================  ===================
Memory         Contents                                             Implementation
=============  ===================================================  ===================
RB ring        512 REs in input order, 256 beats                    two fakeregfile_128x64
Data store     192 REGs, nine data REs of two 7-bit parts a row     four fakeram7_128x64
REG exponents  192 exponents of 4 bits                              flops
Owner table    96 bundle owners of 5 bits                           flops
Command queue  8 commands of 35 bits                                flops
=============  ===================================================  ===================

The ring holds 3.5 RBs of the largest configuration (3 symbols, 4 antennas). The
intake stalls only when a write would overwrite an RE that the combiner has not read.
The data store is written only during a load and read only during images.
