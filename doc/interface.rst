Tundra-CE interface specification
=================================

Tundra-CE estimates the channel of a MIMO-OFDM packet from its training
symbols. It takes the receive FFT's tones for up to four antennas and four
training symbols on an AXI4-Stream slave, and returns on an AXI4-Stream master
a header and a denoised frequency response for every transmit-receive link,
with each link's tap count and flags and a noise variance per antenna.
Software sets the packet format and the tables through APB4. The algorithm is
the iterative DFT-based estimator of "An Efficient Iterative DFT-Based Channel
Estimation for MIMO-OFDM Systems on Multipath Channels", section III, extended
as described in the "Algorithm" section below.

This page is written so that a reference model and a testbench can be built
from it alone. Every number that verification needs is given here once.

Ports
-----

The block has one clock and one synchronous active-low reset.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - 320 MHz clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_s_axis_tvalid``
     - in
     - 1
     - tone input valid
   * - ``o_s_axis_tready``
     - out
     - 1
     - tone input ready, high whenever the block is out of reset
   * - ``i_s_axis_tdata``
     - in
     - 192
     - two tones on four antennas, layout below
   * - ``i_s_axis_tuser``
     - in
     - 18
     - start of packet, tone index, erase flags
   * - ``i_s_axis_tlast``
     - in
     - 1
     - last beat of the packet
   * - ``o_m_axis_tvalid``
     - out
     - 1
     - estimate output valid
   * - ``i_m_axis_tready``
     - in
     - 1
     - detector ready, may be low at any time
   * - ``o_m_axis_tdata``
     - out
     - 128
     - one tone of four links, or a header beat
   * - ``o_m_axis_tuser``
     - out
     - 16
     - header flag, beat index and tone index
   * - ``o_m_axis_tlast``
     - out
     - 1
     - last beat of the output packet
   * - ``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``i_apb_paddr``
     - in
     - 12
     - byte address, bits 1:0 are ignored
   * - ``i_apb_pwdata``
     - in
     - 32
     - write data
   * - ``i_apb_pstrb``
     - in
     - 4
     - byte write strobes
   * - ``i_apb_pprot``
     - in
     - 3
     - ignored
   * - ``o_apb_prdata``
     - out
     - 32
     - read data, zero outside the access phase of a read
   * - ``o_apb_pready``
     - out
     - 1
     - high outside reset, so every access takes two cycles
   * - ``o_apb_pslverr``
     - out
     - 1
     - error response, see "Registers"
   * - ``o_irq``
     - out
     - 1
     - level interrupt, high while an enabled status bit is set

The top module ``tce_top`` takes two parameters.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``EXCISION_EN``
     - 1
     - 0 leaves out the excision test and the jammed-tone detector.
       ``BETA`` and ``GAMMA`` are then ignored and no tone is ever excised or
       flagged.
   * - ``NUM_BANKS``
     - 2
     - 1 leaves out the second estimate bank. A packet can then start only
       when the previous one has left the output.

Reset
-----

The whole block is one clock domain, so there is one reset. While
``i_rst_n`` is low at a rising edge, every register returns to its reset
value, both banks become FREE, every counter and status bit clears and any
packet in flight is lost. During reset ``o_s_axis_tready``,
``o_m_axis_tvalid``, ``o_apb_pready`` and ``o_irq`` are low, so no port
accepts a transfer. ``o_m_axis_tlast`` and ``o_apb_pslverr`` are low and
``o_apb_prdata`` is zero as well. ``o_m_axis_tdata`` and ``o_m_axis_tuser``
are not reset and are defined only while ``o_m_axis_tvalid`` is high. An
output packet cut by reset is never resumed.

One rising edge with ``i_rst_n`` low is enough to reach this state from any
state, and a longer reset acts the same. Because the reset is sampled at the
clock edge, ``i_clk`` must run while it is low, and ``i_rst_n`` must change
only in step with ``i_clk``, when it is asserted and when it is released.
The block contains no reset synchronizer.

``o_s_axis_tready`` is still high in the cycle before the first edge at
which ``i_rst_n`` is sampled low, so a beat valid in that cycle completes its
handshake at that edge. Reset wins at that edge, so the beat is lost with the
rest of its packet. A source that keeps a beat valid through the reset has
it taken at the second rising edge after release, as below.

The output side works the same way. ``o_m_axis_tvalid`` is still high in
the cycle before the first reset edge, so with ``i_m_axis_tready`` high a
beat completes its handshake at that edge and the sink takes it. The block
resets at the same edge, so that beat is the last of its packet to leave,
whether or not it carries TLAST.

The first rising edge at which ``i_rst_n`` is sampled high raises
``o_s_axis_tready`` and ``o_apb_pready``. A beat or an APB access can
therefore complete at the second rising edge after reset is released, and is
handled normally.

An APB access that meets the reset is handled by the rules below.

* ``o_apb_pready`` is still high in the cycle before the first edge at which
  ``i_rst_n`` is sampled low, so an access phase that ends at that edge
  completes on the bus. Reset wins at that edge, so a write changes nothing.
  A read returns the data taken in its setup phase.
* An access in its setup or access phase after that edge waits, because
  ``o_apb_pready`` stays low up to the first edge at which ``i_rst_n`` is
  sampled high. The block takes the access at that edge, as if its setup
  phase ended there, and the access completes at the next edge and acts
  normally.

For example, a write whose setup phase ends at the first reset edge, and
whose master holds the access phase through the reset as APB requires,
completes at the second edge after reset is released and its value is kept.

Tone input
----------

A beat carries tones k and k + 1 of one training symbol on all four antennas.
Sample (a, t) is antenna a and tone k + t, for a = 0..3 and t = 0..1.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Description
   * - sample (a, t) I
     - ``tdata[24*(2a+t) +: 12]``
     - signed 12-bit in-phase value
   * - sample (a, t) Q
     - ``tdata[24*(2a+t)+12 +: 12]``
     - signed 12-bit quadrature value
   * - start of packet
     - ``tuser[0]``
     - set on the first beat of a packet
   * - tone index
     - ``tuser[9:1]``
     - k, the first tone of the beat, always even
   * - erase flag (a, t)
     - ``tuser[10 + 2a + t]``
     - the front end marks sample (a, t) unreliable

A packet is Nsym training symbols, in order, each sent as N/2 beats with tone
index 0, 2, ..., N - 2. It therefore has Nsym * N / 2 beats. The first beat
has the start-of-packet bit and the last beat has TLAST. Tones are in FFT bin
order, so tone 0 is DC. Every tone of every symbol is sent, used or not.
Tone-map and training bits of tones at or above N are ignored, and the
header's count of used tones counts tones below N only. Samples of antennas
a >= Nrx are ignored. ``o_s_axis_tready`` is high
whenever the block is out of reset, so one beat per cycle is taken,
sustained, and gaps of any length are allowed between beats.

Checks on the input
~~~~~~~~~~~~~~~~~~~

Ingest runs these checks on each beat, in this order, and stops at the first
that fails. The expected tone index of the first beat of each symbol is 0, and
after that it is the previous beat's expected index plus 2.

1. A start of packet inside a packet aborts the packet in progress with cause
   TRUNCATED. The beat then starts a new packet and is checked as one.
2. At a start of packet the configuration is checked (see
   "Configuration conflicts"). A conflict aborts with STREAMS and no bank is
   claimed. Otherwise, if no bank is FREE, the packet is dropped with cause
   NO_BANK. Otherwise the lowest-numbered FREE bank is claimed.
3. A tone index above the expected one aborts with TONE_GAP, and one below it
   with TONE_DUP.
4. TLAST on any beat but the last beat of the last symbol aborts with
   EARLY_LAST.
5. The last beat of the last symbol without TLAST aborts with MISSING_LAST.

The tone index is compared with the expected index alone. A beat that
repeats the last beat of a symbol (tone N - 2 where tone 0 of the next symbol
is expected) therefore aborts with TONE_GAP, and a beat with tone 0 where a
higher index is expected aborts with TONE_DUP.

Inside a packet, when ``IDLE_LIMIT`` is not zero and that many consecutive
cycles pass with no beat, the packet is aborted with TRUNCATED at the cycle
where the count is reached.

An abort returns the packet's bank to FREE, sets ``LAST_CAUSE``, counts the
cause and sets the ABORT status bit. A drop counts NO_BANK, sets
``LAST_CAUSE`` and sets the DROP status bit. After an abort or a drop, the
beats of that packet are discarded up to and including the next TLAST beat,
or up to the next start of packet, which starts a new packet. When the
aborting beat itself carries TLAST, discarding ends with it. A beat that
arrives outside a packet and is not a start of packet is discarded, counted
in ``CNT_STRAY`` and sets the STRAY status bit. Discarded beats of an aborted
or dropped packet are not counted as stray.

Recovery takes no cycles. The beat after an aborting beat can start a packet.
A start of packet that truncates its predecessor frees that bank in the same
cycle, and then claims the lowest-numbered FREE bank, counting the one just
freed. It therefore never finds itself without a bank because of the packet
it truncated. The sequence number grows by one at every bank claim, so a
truncated packet and an aborted one each use a number, and it wraps from
0xFFFF to 0. A start of packet that aborts with STREAMS or is dropped with
NO_BANK claims no bank and uses no number.

Configuration conflicts
~~~~~~~~~~~~~~~~~~~~~~~

At a start of packet, ingest checks the configuration the packet will use. Any
of these aborts the packet with STREAMS.

* Nss > Nsym.
* ``PRECURSOR`` > CP or ``LMIN`` > CP, where CP is N/4 or N/8.
* Nsym is 1, 2 or 4 and two of the used cover rows (rows 0 to Nss - 1,
  columns 0 to Nsym - 1) are not orthogonal.
* Nsym is 3 and the used cover rows are not linearly independent (see
  "Least squares and despreading").

Estimate output
---------------

An output packet is a header of six beats followed by the used tones of the
packet's tone map in increasing tone index. Each used tone takes
B = ceil(Nrx * Nss / 4) beats, and beat j of a tone carries links 4j to 4j + 3.
Null tones are not sent. Link l = r * Nss + s is the link from stream s to
antenna r. ``o_m_axis_tvalid`` stays high from the first header beat to the
TLAST handshake, so a packet leaves at one beat per cycle while the detector
is ready. The detector can stall at any beat.

.. list-table:: Output TUSER
   :header-rows: 1

   * - Bits
     - Header beat
     - Data beat
   * - 0
     - 1
     - 0
   * - 3:1
     - header beat index, 0 to 5
     - j, the beat within the tone
   * - 12:4
     - 0
     - tone index
   * - 15:13
     - 0
     - 0

On a data beat, link 4j + i sits in ``tdata[32*i +: 32]``, with I in the low
16 bits and Q in the high 16 bits, both signed. Link positions at or above
Nrx * Nss carry zero. A link with the NO_TONES flag carries zero on every
tone. TLAST is set on the last data beat, or on the last header beat when the
tone map has no used tone.

.. list-table:: Header beat 0
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - sequence number of the packet
   * - 17:16
     - ``N_LOG``
   * - 18
     - ``CP_EIGHTH``
   * - 20:19
     - ``NRX_M1``
   * - 22:21
     - ``NSS_M1``
   * - 24:23
     - ``NSYM_M1``
   * - 26:25
     - ``NITER_M1``
   * - 39:32
     - ``PRECURSOR``
   * - 47:40
     - ``LMIN``
   * - 63:48
     - saturated samples
   * - 79:64
     - erased samples
   * - 89:80
     - used tones in the tone map
   * - all others
     - 0

The saturated and erased samples are counted over at most Nrx * Nsym * N =
8,192 samples, so both counts fit their fields and never saturate.

Header beat 1 holds the noise variance of antenna a in bits ``32*a +: 24``,
as an unsigned floating value (mantissa in bits 15:0, signed exponent in bits
23:16), and in bits ``32*a+24 +: 8`` the number of tones the jammed-tone
detector flagged on antenna a, saturating at 255. Antennas at or above Nrx
carry zero in both fields, and the count is zero when the detector is
disabled.

Header beats 2 to 5 hold link l = 4 * (beat - 2) + i in bits ``32*i +: 32``.
Links at or above Nrx * Nss carry zero.

.. list-table:: Link record in header beats 2 to 5
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - tap count L
   * - 8
     - NOISE_ONLY
   * - 9
     - LONG
   * - 10
     - EXCESS
   * - 11
     - NO_TONES
   * - 21:12
     - tones excised from this link in the packet
   * - 31:22
     - 0

A link is of low confidence when any of its four flags is set.

Packet flow
-----------

The estimate memory has ``NUM_BANKS`` banks. A bank is FREE, INGEST, QUEUED,
PROCESS, READY or DRAIN. A start of packet claims the lowest-numbered FREE
bank (INGEST). When the last beat has been absorbed the bank is QUEUED. Banks
are processed one at a time in arrival order (PROCESS) and then wait for the
output (READY). The output sends READY banks in arrival order (DRAIN), and the
TLAST handshake returns the bank to FREE.

A start of packet accepted at rising edge s finds a bank FREE when the TLAST
handshake of its packet came at or before edge s, or when its packet was
aborted on an earlier beat. Such a bank takes part in the lowest-number rule
like any other FREE bank. For example, when bank 0's TLAST handshake and a
start of packet come at the same edge while bank 1 is FREE, the new packet
claims bank 0.

The output takes the oldest READY bank into DRAIN at the edge after the bank
became READY, or at the edge after the TLAST handshake of the packet before
it when that comes later. It does so whether or not the detector is ready,
so a bank whose packet waits on a stalled detector reads DRAIN in
``STATUS``, and a bank behind it reads READY. The detector's back-pressure
never stops ingest or processing. A packet that finds no FREE bank while
banks wait for the output is dropped with NO_BANK.

Processing never aborts, so every packet that is not aborted during ingest
leaves the output complete, and nothing is sent of an aborted or dropped
packet.

Registers
---------

Addresses are byte addresses of 32-bit registers. Reserved bits read as zero
and ignore writes. A write honours ``i_apb_pstrb`` byte by byte. For an RW
register the merged value takes the strobed bytes of ``i_apb_pwdata`` and
keeps the other bytes, and the checks below apply to it. For a W1S or W1C
register an unstrobed byte counts as zero, so a write acts only through its
strobed bytes. Every field of ``CTRL`` and ``IRQ_STATUS`` is in byte 0, so a
write to them with ``i_apb_pstrb[0]`` low does nothing. The access types are RW
(read-write), RO (read-only), W1S (write one to act, reads zero) and W1C
(write one to clear).

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Type
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x54434531
     - block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - major in 31:16, minor in 15:0
   * - 0x008
     - ``CTRL``
     - W1S
     - 0
     - 0 ``APPLY``, 1 ``CLEAR_COUNTERS``
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - 2:0 bank 0 state, 5:3 bank 1 state (bank state codes below)
   * - 0x010
     - ``CFG0``
     - RW
     - 0x00023330
     - 1:0 ``N_LOG``, 2 ``CP_EIGHTH``, 5:4 ``NRX_M1``, 9:8 ``NSS_M1``,
       13:12 ``NSYM_M1``, 17:16 ``NITER_M1``
   * - 0x014
     - ``CFG1``
     - RW
     - 0x00000100
     - 7:0 ``PRECURSOR``, 15:8 ``LMIN``, 21:16 ``OUT_SCALE`` (signed)
   * - 0x018
     - ``CFG2``
     - RW
     - 0x00180600
     - 15:0 ``BETA`` (unsigned, 8 fraction bits), 23:16 ``LONG_RATIO``
   * - 0x01C
     - ``SIGMA2_FLOOR``
     - RW
     - 0
     - 15:0 mantissa, 23:16 signed exponent
   * - 0x020
     - ``IDLE_LIMIT``
     - RW
     - 0
     - 15:0 cycles without a beat inside a packet, 0 disables
   * - 0x024
     - ``COVER``
     - RW
     - 0x00006CA0
     - bit 4s + n set means C[s][n] = -1, clear means +1
   * - 0x028
     - ``CFG3``
     - RW
     - 0x0000000C
     - 7:0 ``GAMMA`` (unsigned integer)
   * - 0x030
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 DONE, 1 ABORT, 2 DROP, 3 LOW_CONF, 4 STRAY
   * - 0x034
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per status bit
   * - 0x038
     - ``LAST_CAUSE``
     - RO
     - 0
     - 2:0 cause code of the last abort or drop
   * - 0x03C
     - ``SEQ``
     - RO
     - 0
     - 15:0 sequence number the next claim will use
   * - 0x040 to 0x074
     - counters
     - RO
     - 0
     - see below
   * - 0x100 to 0x13C
     - ``TONE_MAP[0..15]``
     - RW
     - 0
     - bit b of word w set means tone 32w + b is used
   * - 0x200 to 0x27C
     - ``TRAINING[0..31]``
     - RW
     - 0
     - bits 2b+1:2b of word w are the quadrant q of tone 16w + b

``N_LOG`` selects N = 64 << ``N_LOG``. ``CP_EIGHTH`` selects CP = N/8, and
CP = N/4 when clear. ``NRX_M1``, ``NSS_M1``, ``NSYM_M1`` and ``NITER_M1`` hold
Nrx - 1, Nss - 1, Nsym - 1 and Niter - 1. ``PRECURSOR`` is P, the number of
taps at the end of the impulse response that are kept as channel, and ``LMIN``
is the minimum window Lmin. ``OUT_SCALE`` is S, the output's power-of-two
scale. ``BETA`` is the excision threshold, where 0 disables excision.
``LONG_RATIO`` is the ratio of the echo test beyond the prefix, and 0
disables the echo and the head test (rules 2 and 4 of "Tap statistics and
decision"). ``GAMMA``
is the threshold of the jammed-tone detector (see "Jammed-tone detector"),
where 0 disables the detector. It is independent of ``BETA``. Software
that never writes ``CFG3`` runs with the detector at its reset threshold.
The training
symbol on tone k is j^q for the quadrant q of that tone. The reset value of
``COVER`` is the 4 x 4 Hadamard cover with rows ++++, +-+-, ++-- and +--+.

The bank state codes are FREE 0, INGEST 1, QUEUED 2, PROCESS 3, READY 4 and
DRAIN 5. Bank 1 reads as FREE in the ``NUM_BANKS`` = 1 build.

Counters are 32 bits, saturate at 2^32 - 1 and clear when ``CLEAR_COUNTERS``
is written. A clear and an event at the same edge leave the counter at zero.
The edge at which each event is recorded is given in "Event timing" below.

.. list-table::
   :header-rows: 1

   * - Address
     - Counter
     - Counts
   * - 0x040
     - ``CNT_STREAMS``
     - aborts with cause STREAMS
   * - 0x044
     - ``CNT_TONE_GAP``
     - aborts with cause TONE_GAP
   * - 0x048
     - ``CNT_TONE_DUP``
     - aborts with cause TONE_DUP
   * - 0x04C
     - ``CNT_EARLY_LAST``
     - aborts with cause EARLY_LAST
   * - 0x050
     - ``CNT_MISSING_LAST``
     - aborts with cause MISSING_LAST
   * - 0x054
     - ``CNT_TRUNCATED``
     - aborts with cause TRUNCATED
   * - 0x058
     - ``CNT_NO_BANK``
     - packets dropped with cause NO_BANK
   * - 0x05C
     - ``CNT_STRAY``
     - stray beats
   * - 0x060
     - ``CNT_SAT``
     - saturated samples of output packets (header beat 0)
   * - 0x064
     - ``CNT_ERASED``
     - erased samples of output packets (header beat 0)
   * - 0x068
     - ``CNT_EXCISED``
     - excised tones of output packets, summed over links
   * - 0x06C
     - ``CNT_LOW_CONF``
     - low-confidence links of output packets
   * - 0x070
     - ``CNT_OUT_SAT``
     - output samples that saturated
   * - 0x074
     - ``CNT_PACKETS``
     - output packets

The packet counters from ``CNT_SAT`` on are updated at the TLAST handshake of
the output packet. The cause counters are updated at the abort or drop.

Cause codes are STREAMS 1, TONE_GAP 2, TONE_DUP 3, EARLY_LAST 4, MISSING_LAST
5, TRUNCATED 6 and NO_BANK 7.

Event timing
~~~~~~~~~~~~

An APB write acts at the rising edge that completes it. A read returns the
values left by the edge at which its setup phase begins, which is the edge
before the one that samples ``i_apb_psel`` high with ``i_apb_penable`` low.
It sees every event recorded at or before that edge and none recorded later.
``o_irq`` follows ``IRQ_STATUS`` and ``IRQ_ENABLE`` in the same cycle.

Events are recorded at fixed edges.

.. list-table::
   :header-rows: 1

   * - Event
     - Recorded at edge
     - Registers changed
   * - stray beat accepted at edge t
     - t + 1
     - ``CNT_STRAY``, STRAY
   * - abort or drop found on a beat accepted at edge t
     - t + 1, or t + 2 when edge t + 1 records an earlier cause
     - the cause's counter, ``LAST_CAUSE``, ABORT or DROP
   * - ``IDLE_LIMIT`` abort, where the packet's last beat was accepted at edge t
     - t + ``IDLE_LIMIT`` + 1
     - ``CNT_TRUNCATED``, ``LAST_CAUSE``, ABORT
   * - bank claim by a start of packet accepted at edge t
     - t + 1
     - ``SEQ``, bank state INGEST in ``STATUS``
   * - abort of a packet on a beat accepted at edge t, or an ``IDLE_LIMIT``
       abort recorded at edge t
     - t + 1, or t for the ``IDLE_LIMIT`` abort
     - bank state FREE in ``STATUS``
   * - abort of a start of packet accepted at edge t that claims its bank
       and fails its own check
     - t + 2, after INGEST at t + 1
     - bank state FREE in ``STATUS``
   * - TLAST handshake of an output packet at edge t
     - t
     - the packet counters, DONE, LOW_CONF, bank state FREE in ``STATUS``

Causes are recorded one per edge, in the order in which they arise. Only a
start of packet that truncates a packet and then fails its own check gives
two causes on one beat, so TRUNCATED is recorded at t + 1 and the second
cause at t + 2. A cause of the next beat then moves to the edge after that,
and so on while every beat gives a cause.

For example, take a stray beat accepted at edge t. A ``CLEAR_COUNTERS`` write
that completes at edge t or earlier leaves ``CNT_STRAY`` at one, one that
completes at t + 1 meets the event and leaves zero, and a later one leaves
zero as well. A write of one to the STRAY bit that completes at t or earlier
leaves the bit set, one at t + 1 meets the event and leaves it set, and one
at t + 2 or later clears it.

Errors on APB
~~~~~~~~~~~~~

An access gets PSLVERR, and a write then changes nothing, in these cases.

* The address is not in the map above.
* A write to an RO register.
* A write to ``CFG1`` with ``PRECURSOR`` > 128, ``LMIN`` = 0 or ``LMIN`` > 128.
* A write to ``SIGMA2_FLOOR`` whose mantissa is neither zero nor has bit 15
  set.

Cross-field limits, such as ``PRECURSOR`` > CP, are not checked at the write.
They abort the packet that would use them (see "Configuration conflicts").

Shadowing and apply
~~~~~~~~~~~~~~~~~~~

The registers from ``CFG0`` to ``CFG3`` (0x010 to 0x028, which include
``SIGMA2_FLOOR``, ``IDLE_LIMIT`` and ``COVER``), ``TONE_MAP`` and ``TRAINING``
are shadow registers. Reading them returns what software wrote. Writing
``APPLY`` copies every shadow register into the active set at the rising edge
that completes the write. Every start of packet copies the active set into the
bank it claims, whether or not an apply happened since the last packet, and
the packet uses that copy until its bank is FREE again. A start of packet
accepted at rising edge s uses the active set with every apply completed at or
before edge s. Writes made after an apply, or while a packet runs, therefore
never reach a packet until the next apply, and a packet never sees half of an
update. ``IRQ_ENABLE`` is not shadowed and acts at the edge that completes its
write.

Interrupts
~~~~~~~~~~

A status bit is set by its event and cleared by writing one to it. When an
event and a clear meet at one edge, the bit stays set. ``o_irq`` is high while
any bit of ``IRQ_STATUS`` and ``IRQ_ENABLE`` are both set.

.. list-table::
   :header-rows: 1

   * - Bit
     - Set by
   * - DONE
     - the TLAST handshake of an output packet
   * - ABORT
     - an abort, of any cause but NO_BANK
   * - DROP
     - a drop with NO_BANK
   * - LOW_CONF
     - the TLAST handshake of an output packet with a low-confidence link
   * - STRAY
     - a stray beat

Algorithm
---------

This section defines the arithmetic bit by bit. The reference model's
bit-accurate mode follows it exactly and the RTL must match every output bit.
The model's double-precision mode runs the same steps on real numbers without
the rounding, saturation and block exponents.

We use N = 64 << ``N_LOG`` tones, n = log2 N, CP = N/4 or N/8, P =
``PRECURSOR``, Lmin = ``LMIN`` and M = N/8. Tone k and tap t run from 0 to N -
1. The number of links is Nrx * Nss.

Helper operations on integers:

* ``rnd(x, s)`` is ``floor((x + 2^(s-1)) / 2^s)`` for s > 0 and x for s = 0,
  so halves round up.
* ``shift(x, s)`` is ``rnd(x, s)`` for s > 0 and ``x * 2^-s`` for s <= 0.
* ``satw(x)`` clamps x to the signed w-bit range.
* ``bitlen(x)`` of x >= 0 is the number of bits of x, with ``bitlen(0)`` = 0.
* ``norm(x)`` is x for x >= 0 and -x - 1 for x < 0.
* An unsigned floating value is a pair (mantissa, exponent) with value
  mantissa * 2^exponent. Hardware keeps the mantissa in [2^15, 2^16), or zero
  with exponent 0. The largest value is (0xFFFF, 127).

Least squares and despreading
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Ingest rotates sample Y of tone k by the conjugate of the training symbol j^q,
giving 13-bit values without rounding: q = 0 keeps (I, Q), q = 1 gives (Q,
-I), q = 2 gives (-I, -Q) and q = 3 gives (-Q, I).

A sample is saturated when its raw I or Q is -2048 or 2047. The header counts
saturated samples and erased samples over every tone of every symbol of the
antennas a < Nrx.

The least-squares estimate of link (r, s) uses coefficients d[s][n] and a
scale. The cover is C[s][n] = +1 or -1.

.. list-table::
   :header-rows: 1

   * - Nsym
     - Nss
     - d[s][n]
     - scale
   * - 1, 2 or 4
     - any allowed
     - C[s][n]
     - 1/Nsym
   * - 3
     - 1
     - C[0][n]
     - 1/3
   * - 3
     - 2
     - (3 C[s][n] - a C[1-s][n]) / 2, where a = C[0]·C[1], which must be +1
       or -1
     - 1/4
   * - 3
     - 3
     - the entries of 2 C^-1 transposed, so d[s][n] = 2 (C^-1)[n][s]
     - 1/2

For Nsym = 3 and Nss = 3, C must be invertible (its determinant is then +4 or
-4, and 2 C^-1 has entries -1, 0 and +1). For Nss = 2, the rows must differ in
exactly one or exactly two places, so that a is +1 or -1. This is the
least-squares inverse of the cover, written with adds, subtracts and shifts.

The raw sum is ``S = sum over n of d[s][n] * Y_n[r][k]`` over the rotated
samples, and the LS value is kept with 16 fraction bits as
``V = S * 2^16 * scale`` for scales 1, 1/2 and 1/4, and ``V = S * 21845`` for
scale 1/3.

The despreading gain G of a link is the sum over n of the squares of
d[s][n] * scale. It is 1/Nsym for orthogonal covers, 1/3 for Nsym = 3 and one
stream, 3/8 for two streams and 1/2 for three.

Jammed-tone detector
~~~~~~~~~~~~~~~~~~~~

The detector runs once per packet, before iteration 1 of any link, when
``EXCISION_EN`` = 1 and ``GAMMA`` is not zero. It looks for tones whose
received power stands far above both the antenna's typical tone and the
tones around them. A flagged tone is unknown for every link of the antenna,
exactly like a tone whose erase flag is set.

Each antenna r < Nrx first runs its own test. Let U(r) be the tones that the
tone map marks used and whose erase flag on antenna r is clear in every
symbol. The test works on the raw 12-bit samples (I, Q) of the antenna, in
which the rotation by the training symbol makes no difference to the power.

* The power of a sample is I^2 + Q^2, at most 2^23.
* ``Ptone(k)`` is the sum of the powers of tone k over the Nsym symbols, at
  most 2^25.
* ``Psum`` is the sum of the powers of every sample of a used tone whose
  erase flag is clear in its own symbol, at most 2^34, and ``Nsamp`` is the
  number of these samples, at most 2,048.
* A tone k of U(r) is kept when ``Ptone(k) * Nsamp <= 4 * Nsym * Psum``.
* ``Nkept`` is the number of kept tones and ``Pkept`` the sum of their
  ``Ptone(k)``, at most 2^34.
* The neighbours of tone k are the tones (k + d) mod N and (k - d) mod N for
  d = 4 to 7. ``Nnear(k)`` is the number of kept neighbours (0 to 8) and
  ``Pnear(k)`` the sum of their ``Ptone``, at most 2^28.
* Antenna r raises tone k of U(r) when ``Pkept`` > 0 and both
  ``Ptone(k) * Nkept > GAMMA * Pkept`` and
  ``Ptone(k) * Nnear(k) > GAMMA * Pnear(k)``.

A tone k of U(r) is then flagged on antenna r when any antenna below Nrx
raises it. The flag count of antenna r in header beat 1 is the number of its
flagged tones.

Every quantity is an exact integer, with no rounding or saturation, and every
product fits 42 bits unsigned. In words, Nsym Psum / Nsamp is the mean tone
power of the antenna, the tones above four times it are left out of a
censored mean Pkept / Nkept and out of every neighbour sum, and a tone is
raised when its power exceeds ``GAMMA`` times the censored mean and
``GAMMA`` times the mean of its kept neighbours. The first mean counts
samples rather than tones, so that ingest can add each sample as it arrives.
An erased sample is left out, while the other samples of a tone erased in
some symbol still count. The neighbours skip d = 1 to 3, so that an
interferer four tones wide that is too weak to be censored still leaves
clean neighbours on both sides. The double-precision mode of the model flags
the same tones.

The test against the neighbours keeps the detector off a clean channel whose
power gathers in part of the band. With eight equal taps at N = 64 the main
lobe (tones 1 to 3 and 61 to 63) passes the first comparison but fails the
second, because the lobe's own flanks sit among the neighbours. Sharing the
flags across antennas catches an interferer that fades on some antennas.

These cases follow from the rule.

* When ``Pkept`` = 0, which includes ``Nkept`` = 0, the antenna raises no
  tone.
* When ``Nnear(k)`` = 0, tone k is not raised, because both sides of the last
  comparison are 0.
* Each antenna's own test leaves at least one tone of U(r) unraised when
  ``GAMMA`` >= 1, because the kept tone with the smallest ``Ptone(k)`` has
  ``Ptone(k) * Nkept <= Pkept``. A tone raised by another antenna can still
  take the last known tone of an antenna. Its links then have K = 0 (see
  "Known tones").

The rule has limits that software should know.

* A clean channel whose power gathers in a narrow lobe wider than the
  neighbour test allows loses tones to it. Twelve or sixteen equal in-phase
  taps at N = 64 have two to four tones of their main lobe flagged, and the
  estimate is then lost (NMSE near 0 dB against about -33 dB with ``GAMMA``
  = 0, in the equal-tap table of ``make model MODEL_ARGS=--detector``).
  Software that expects such channels sets ``GAMMA`` to 0.
* A tone with no kept neighbour four to seven tones away is never raised, so
  a tone map that uses every eighth tone turns the detector off. Such tones
  are left to the excision pass.
* An interferer at the edge of the used band costs more than one in the
  middle, even when every jammed tone is flagged, because flagged tones at
  the edge are estimated from one side only.

For example, take N = 64 with tones 1 to 52 used, no erasure, Nsym = 4 and
every sample (100, 0), except tones 5, 20 and 40 of antenna 2, where every
sample is (1000, 0). On antenna 2, Nsamp = 208, Psum = 4 * (49 * 10^4 + 3 *
10^6) = 13,960,000 and 4 Nsym Psum = 223,360,000. A tone at (100, 0) has
Ptone = 40,000, and 40,000 * 208 = 8,320,000 keeps it. The strong tones have
Ptone = 4,000,000, and 832,000,000 censors them. So Nkept = 49, Pkept =
1,960,000 and ``GAMMA`` * Pkept = 23,520,000 at ``GAMMA`` = 12. The strong
tones give 4,000,000 * 49 = 196,000,000 and pass. The neighbours of tone 5
are tones 9 to 12 and 1 (tones 0, 63 and 62 are unused), so Nnear = 5, Pnear
= 200,000 and 4,000,000 * 5 = 20,000,000 exceeds 12 * 200,000 = 2,400,000.
Antenna 2 raises tones 5, 20 and 40, no other antenna raises a tone, and all
four antennas get the three flags.

A flagged tone is never tested by an excision pass and never counts in a
link's excised count, in ``CNT_EXCISED`` or in the header's erased samples.
Unused tones, tones at or above N and antennas at or above Nrx are never
flagged and add nothing to the sums.

Known tones
~~~~~~~~~~~

Tone k is known for link (r, s) when the tone map marks it used, the erase
flag of antenna r is clear on that tone in every symbol, the jammed-tone
detector has not flagged it on antenna r, and no excision pass of this packet
has excised it for this link. K is the number of known tones. A link with K
= 0 before iteration 1, from erasures or from flags, has no estimate. It gets a zero response, L =
Lmin, the single flag NO_TONES, an excised count of 0 and the largest noise
variance, and runs no transform.

Block exponents
~~~~~~~~~~~~~~~

Work data are 16-bit mantissas with one exponent per block, and the value of a
sample is mantissa * 2^exponent in units of rotated input samples. Let A(r) be
the largest of ``|I|`` and ``|Q|`` over every rotated sample of antenna r in every
symbol and tone of the packet, flagged tones included. The LS exponent of the antenna's links is
``e_LS = bitlen(A(r)) - 14``. The LS mantissa of a known tone at exponent e is
``m_LS = sat16(rnd(V, 16 + e))``. A mantissa m at exponent e_W is carried to
exponent e >= e_W as ``sat16(rnd(m, e - e_W))``.

Every block exponent is a signed 8-bit value, and none of them saturates. The
table gives the range of each for Niter up to 4. The ranges follow from the
number formats alone. A transform's renormalization shift sh (see Transform
below) lies between -15, for a block of zeros, and 6, for a peak at the 22-bit
limit. An inverse transform therefore returns e_h = e_F + sh - 4, and a
forward transform with h = 1 to 9 halving stages returns e_W = e_h + h + sh -
4. One iteration can raise the exponent by at most 13, and every feed starts
again from e_LS or above.

.. list-table::
   :header-rows: 1

   * - Exponent
     - Carried by
     - Range
     - Reason
   * - e_LS
     - refill, LS jobs
     - -14 to -2
     - A(r) is at most 2048, so bitlen(A(r)) is 0 to 12
   * - e_F and e_X
     - refill feeds and excision pass, engine input of an inverse transform
     - -14 to 37
     - never below e_LS, and at most 13 i - 15 in iteration i
   * - e_h
     - engine output of an inverse transform, sequencer, window feed,
       engine input of a forward transform
     - -33 to 39
     - e_F - 19 to e_F + 2
   * - e_W
     - engine output of a forward transform, sequencer, output
     - -51 to 50
     - e_h - 18 to e_h + 11, and at most 13 i - 2 in iteration i
   * - e_W + S
     - output shift
     - -83 to 81
     - S is -32 to 31
   * - 2 e_X + 8 - F.exponent
     - excision threshold shift
     - -147 to 210
     - F.exponent is -128 to 127

The engine alone accepts input exponents from -33 to 39 with 0 to n halving
stages, and its output exponent then lies between -61 and 50. The RTL checks
the ranges of e_LS, e_F, e_X, e_h and e_W, and the engine's own, with
assertions where each exponent is formed or taken in. The two shifts are
formed in fields wide enough for any 8-bit exponent. The output clamps its
shift e_W + S at -16 and 16, which changes no result, because a larger shift
gives zero or saturation in either direction.

Iterations
~~~~~~~~~~

Each link runs Niter iterations, i = 1 to Niter. An iteration has an
excision pass (iterations i > 1 only, when enabled), an inverse transform, a
tap decision, a window and a forward transform. The forward transform's
output, H_W at exponent e_W, is the estimate after the last iteration and the
previous estimate of the next one.

Every link runs exactly Niter iterations, whatever its excision passes find,
so the run length of a packet never depends on the data. The only exception
is a link that loses its last known tone, which ends at once (see below).

Excision pass
~~~~~~~~~~~~~

The pass runs in iteration i > 1 when ``EXCISION_EN`` = 1 and ``BETA`` is not
zero. Let sigma2 and the signal level be the link's values from the previous
iteration, and F the largest of sigma2, the signal level and
``SIGMA2_FLOOR``, compared by value. When F is zero the pass excises
nothing. Otherwise, at the exponent ``e_X = max(e_LS, e_W)``,
every known tone has

* ``dI = m_LS.I - m_W.I`` and ``dQ = m_LS.Q - m_W.Q``, with m_LS taken at
  e_X straight from V (one rounding) and m_W carried to e_X,
* ``D = dI^2 + dQ^2``,
* ``T = shift(BETA * F.mantissa, 2 e_X + 8 - F.exponent)``, clamped to
  2^40 - 1,

and the tone is excised when D > T. An excised tone stays unknown for the rest
of the packet. The link's excised count grows by the number of tones excised,
and K shrinks by it. If K becomes 0 the link ends at once as a link with no
known tone, but keeps its excised count.

Spectrum for the inverse transform
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The feed works at exponent e_F and sends 16-bit mantissas.

* Interpolating feed, in iteration 1 and in any iteration whose excision pass
  excised a tone: e_F = e_LS. Known tones take m_LS. Unknown tones are
  interpolated from the known tones as below.
* Refill feed, in every other iteration: e_F = max(e_LS, e_W). Known tones
  take m_LS at e_F, formed straight from V, and unknown tones take m_W
  carried to e_F.

Interpolation with R = 32: the known tones are taken cyclically, so the
previous known tone of an unknown tone k is a (possibly a - N, the last known
tone of the spectrum) and the next is b (possibly b + N). With values Va and
Vb, ``a' = max(a, b - R - 1)``, ``D = b - a'`` and ``t = k - a'``:

* if t <= 0, the tone takes Va;
* otherwise it takes ``Va + rnd((Vb - Va) * t * RECIP[D], 16)`` on I and Q
  separately, with ``RECIP[D] = floor(65536 / D + 1/2)``.

A run of R unknown tones or fewer is therefore a linear ramp, and a longer run
holds Va and ramps over its last R tones. With one known tone every tone takes
its value.

The interpolation follows a channel whose taps start at tap 0. One that starts
d taps early or late turns in phase across the null tones, and the refills do
not remove the error. On the standard tone map at N = 64 and 30 dB (4x4, four
training symbols, three iterations, registers at reset, SNR as the signal
summed over the streams against the noise per receive tone), a 3-tap channel
reaches about -39 dB NMSE at d = 0, -29 and -23 dB at d = -2 and -3 (with P =
4), and about -27, -19 and -16 dB at d = +2, +3 and +5, while with every tone
used it stays between -37 and -41 dB (``make model MODEL_ARGS="--offset
--channels 160"``).

Transform
~~~~~~~~~

The engine computes an N-point DFT of 16-bit mantissas x[0..N-1] at exponent
e_in, with ``h`` halving stages, in either direction. Inside it keeps 22-bit
signed I and Q with 4 fraction bits. Every operation below saturates its
result with ``sat22``. The transform has n radix-2 stages, numbered from 0 in
the order below, and stage s halves when ``s < h``. Inside ``lane()`` the
stages of the leading ``small()`` come first and those of the inner
``lane()`` follow, and every lane and every group uses the same numbers.

* ``bfly(a, b, s)`` returns a + b and a - b, each passed through ``rnd(., 1)``
  when stage s halves.
* ``twid(v, L, p)`` multiplies v by W = exp(-2 pi i p / L). With p taken
  mod L, p = 0 returns v, 4p = L returns (v.Q, -v.I), 2p = L returns (-v.I,
  -v.Q) and 4p = 3L returns (-v.Q, v.I). Any other p uses
  ``c = floor(cos(2 pi p / L) * 2^14 + 1/2)`` and
  ``s = floor(-sin(2 pi p / L) * 2^14 + 1/2)``, and returns
  ``(rnd(v.I c - v.Q s, 14), rnd(v.I s + v.Q c, 14))``.
* ``small(y)`` for P = 2, 4 or 8 points is a radix-2 decimation-in-frequency
  DFT. For span = P, P/2, ..., 2, in that order and as one stage each, every
  block of ``span`` entries pairs entry t with entry t + span/2 (t < span/2),
  keeps the sum in place of entry t and puts ``twid(difference, span, t)`` in
  place of entry t + span/2. The results are then read in bit-reversed order,
  so ``small`` returns the DFT in natural order.
* ``lane(y)`` for M points: when M = 1 it returns y. Otherwise the leading
  size P is 8 for M = 8 and M = 64, 4 for M = 32 and 2 for M = 16, and Q = M /
  P. For each q < Q, ``G_q = small(y[q], y[q + Q], ..., y[q + (P-1) Q])``.
  Then every ``G_q[k1]`` becomes ``twid(G_q[k1], M, q k1)``. For each k1 < P,
  ``Z = lane(G_0[k1], ..., G_(Q-1)[k1])`` and ``out[k1 + P k2] = Z[k2]``.

The transform is then:

1. For the inverse direction, every input is conjugated.
2. ``v[t] = x[t] * 16``.
3. For each lane j < 8, ``A_j = lane(v[j], v[8 + j], ..., v[8 (M-1) + j])``.
   These are stages 0 to log2 M - 1.
4. ``A_j[k1]`` becomes ``twid(A_j[k1], N, j k1)``.
5. For each k1 < M, ``X[k1 + M k2] = small(A_0[k1], ..., A_7[k1])[k2]``.
   These are the last three stages.
6. For the inverse direction, every output is conjugated.
7. Renormalization: B is the bitwise OR of ``norm()`` of every output I and Q,
   ``sh = bitlen(B) - 15``, and each output is ``sat16(shift(X, sh))``.

The output exponent is ``e_out = e_in + h + sh - 4``, less n for the inverse
direction. The inverse transform halves at every stage (h = n), so its output
is the inverse DFT with the 1/N factor.

Tap statistics and decision
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The inverse transform gives taps h[t] at exponent e_h. The tap power is
``p[t] = h.I^2 + h.Q^2`` of the mantissas. The noise region is Omega = [CP, N
- P) with ``|Omega|`` = N - P - CP taps. Three parts of it serve the tests
beyond the prefix. The head is [CP, 2 CP), the CP taps that follow the
prefix. The inner region Omega' = [CP, N - P - N/16) is Omega less its last
N/16 taps (the tail), with ``|Omega'|`` = N - P - CP - N/16 taps. Two fixed
regions of N/4 taps each give the noise floor: the middle region [7N/16,
11N/16) and the late region [11N/16, 15N/16). They do not move with P, and
either may hold precursor taps. The first and the last N/16 taps, [0, N/16)
and [N - N/16, N), are the two sides of tap 0.

* Emax is the largest p over Omega, Snoise the sum of p over Omega and Sin the
  sum of p over the other taps.
* Shead is the sum of p over the head, Sinner the sum of p over Omega' and
  Xmax the largest p over Omega'.
* S2 and S1 are the sums of p over the middle and the late region. The floor
  Sfar is S1 when ``S1 <= 4 S2`` and S2 otherwise.
* Sfirst and Slast are the sums of p over the first and the last N/16 taps.
* ``E3(i) = p[i-3] + p[i-2] + p[i-1]`` for i = 3 to CP. The hit is the
  largest i with E3(i) > 3 Emax. There may be none.

The inner region is flat when ``2 Sinner * N/4 <= 5 |Omega'| * Sfar``, that
is, when its mean tap power is at most 2.5 times that of the floor. The
decision takes the first rule that applies:

1. ``Snoise - Sinner > 2 Sin``: L = CP, flag EXCESS.
2. ``LONG_RATIO`` is not zero and
   ``Xmax * (|Omega'| - 1) > LONG_RATIO * (Sinner - Xmax)``: L = CP, flag
   LONG.
3. The inner region is flat, ``Sin * N/4 <= 8 (CP + P) * Sfar``,
   ``Sfar * |Omega'| <= 3 Sinner * N/4`` and ``Sfirst <= Slast + 2 Sfar``:
   L = Lmin, flag NOISE_ONLY.
4. ``LONG_RATIO`` is not zero and
   ``Shead * (|Omega'| + 2 CP) > 3 CP * Sinner``: L = CP, flag LONG.
5. The inner region is not flat and
   ``4 (Sinner * N/4 - |Omega'| * Sfar) > Sin * N/4 - (CP + P) * Sfar``, or
   ``2 ((Snoise - Sinner) * N/4 - N/16 * Sfar) > Sin * N/4 - (CP + P) *
   Sfar``: L = CP, flag EXCESS.
6. No hit: L = Lmin, flag NOISE_ONLY.
7. The hit is CP: L = CP, flag LONG.
8. Otherwise L = max(hit, Lmin), no flag.

Every quantity is an exact integer and every side of a comparison above
fits 52 bits signed.

Rule 1 catches a channel whose first taps arrive earlier than the precursor
window allows, because they land in the tail. It needs twice the power of
the taps inside, so that the interpolation leakage described below cannot
trip it on noise alone.

The floor comes from the two fixed regions because a channel longer than
the prefix can reach deep into Omega. A channel of up to 5N/8 taps leaves
the late region to noise, and a channel that starts in a wide precursor
window, or a late cluster of taps, leaves the middle region to noise. When
the late region holds more than four times the power of the middle region,
the middle region is taken. The factor is wide because at N = 64 each region
has only 16 taps, and the late region also picks up some of the leakage
next to tap 0.

Rule 3 finds a link with no channel, and it has four parts. The inner and
the floor means must agree within a factor of 2.5 one way and 3 the other,
so that channel taps in Omega' or in the floor regions cannot pass for
noise. The taps inside must carry at most 8 times the mean tap power of the
floor. Last, the first N/16 taps must hold no more power than the last N/16
taps plus twice the floor. This part tells a weak channel from noise alone.
With noise alone, the ramps and held values across a wide band of unknown
tones turn the noise of the known tones at its edges into power that gathers
in the taps next to tap 0, on both sides and in equal measure, and on the
standard tone maps that power reaches several times the floor. A channel
that starts at tap 0 puts its power after tap 0 only. One that starts early,
as a precursor window allows, puts its first taps at the end of the
response, where the last N/16 taps can hold them. At 0 dB on the standard
maps, the first N/16 taps of a 5- to 12-tap channel exceed the last N/16 by
a median of about 10 times the mean floor tap power per tap, against less
than 1 for noise alone.

Rule 5 finds a channel that runs on past the prefix. Either the inner
region is not flat and its power above the floor is at least a quarter of
the power above the floor inside, or the tail holds at least half as much
power above the floor as the taps inside. The first test leaves out the
tail, whose power is mostly the leakage next to tap 0, and the second,
which needs far more power there, catches a path just before tap 0 (or
before the precursor window) that rule 1 lets through.

Rules 2 and 4 find channels longer than the prefix that rule 5 can miss,
because their late taps hold only part of the power. Rule 2 finds a single
echo. It compares the largest tap of Omega' with the mean of the other taps
of Omega', which noise alone exceeds by a factor of a few at most. Values of
``LONG_RATIO`` below about 8 therefore flag most links, noise and clean
channels alike. Rule 4 finds late taps just past the prefix. Written out, it
says that the mean tap power of the head exceeds three times the mean over
the rest of Omega', the ``|Omega'|`` - CP taps from 2 CP on.

The tests beyond the prefix leave out the tail just before tap 0 (or before
the precursor window). The interpolation across a wide band of unknown tones
leaves part of the channel there as leakage, and on the standard tone map at
N = 512 the largest tap of Omega is tap N - 1 or N - 2 in most links of a
clean 5-tap channel. Those taps still count in Emax, Snoise and the noise of
the link. Rule 1 comes before rule 2, because the leakage next to early taps
can stand out as an echo in Omega'.

The rules have limits that software should know. The figures below are
those of ``make model MODEL_ARGS="--long --channels 160"`` at 4x4, with four
training symbols and the registers at reset apart from P, and with the SNR
taken as the signal summed over the streams against the noise per receive
tone. Figures said to be on the bit-accurate or the double-precision model
were run at the same settings and the configuration given, and no make
target repeats them.

A Rayleigh link in a deep fade can fall to Lmin with NOISE_ONLY, because
its first N/16 taps then stand no higher above the last N/16 than those of
noise alone. On the standard tone maps that is 13% to 37% of the links of
the 5- to 12-tap profiles at 0 dB, up to 10% at 5 dB and up to 1.2% at 10
dB, at every N and both prefixes, with P = 0 or CP. With every tap at its
mean power and a random phase, at most 3.8% of the links fall to NOISE_ONLY
at 0 dB and none at 5 dB (N = 64 and 512, CP = N/4). Noise alone at 200 LSB
rms in I and in Q falls to NOISE_ONLY on every link at N = 512, with both
prefixes and P = 0 or CP. At N = 64 it does on at least 398 of 400 links
per configuration, and the rest are clamped at L = CP (``make model
MODEL_ARGS="--long --channels 400"``). Noise alone can also exceed the
allowance of twice the floor for the first N/16 taps, so that rule 3 does
not apply and the link may end unflagged at the scan's L. On a map that uses
half of the band (tones 1 to N/4 - 1 and 3N/4 to N - 1) it happens often. On
the bit-accurate model, noise alone at 200 LSB rms on such a map ends
unflagged on 26 of 160 links at N = 64, CP = 16 and P = 0, and on 63 of 160
at N = 512, CP = 128 and P = 3. In double precision 20% to 38% of the links
end unflagged at every N, with both prefixes and P = 0, 3 or CP. On a comb
map that uses every third tone, noise alone falls to NOISE_ONLY on at most a
third of the links and clean channels can be flagged LONG on every link. The
cause of that has not been worked out.

A channel that reaches into the late region leaves neither floor region to
noise. With P = 0 and 48 equal taps at N = 64 and CP = 16, about half of the
links are clamped and most of the rest fall to NOISE_ONLY, and 56 equal taps
fall to NOISE_ONLY on 99% of the links. At N = 512 on a band map (tones 6 to
250 and 262 to 506 used, CP = 128), 384 equal taps are clamped on 45% to 74%
of the links and fall to NOISE_ONLY on the rest, and 448 equal taps fall to
NOISE_ONLY on every link. A channel whose taps past the prefix hold a third
of its power (4 taps at 0 to 3 and 4 at 20 to 23, N = 64, CP = 16) passes
every rule on 1% to 2% of the links at 10 dB. A late cluster as strong as
the main tap (5 taps at 46 to 50 with N = 64, or 16 taps at 96 to 111
with N = 128) is clamped on 95% to 97% of the links at 30 dB, but at 0 dB
68% to 78% of the links fall to NOISE_ONLY.

A short cluster that crosses tap 11N/16, the boundary between the two floor
regions, raises both of them above the noise. The inner region then counts
as flat and a cluster tap sets Emax, so the link falls to NOISE_ONLY or ends
unflagged, although more of its power lies past the prefix than inside. On
the bit-accurate model at N = 64, CP = 16, P = 0 and 30 dB, with Rayleigh
taps at 0 to 3 and 8 taps at 40 to 47 of the same total power, 79 of the 100
links (of 160) with more power past the prefix than inside are not clamped.
69 of them fall to NOISE_ONLY with L = 1 and 10 end unflagged at L = 3 or 4.
Of 8-tap clusters that start at 20 to 56, only those that start at 38 to 42
fail in this way, and one wholly in the late region is clamped on about 97%
of the links. A cluster of N/8 taps at 5N/8 to 3N/4 - 1 is left unclamped on
68 of 95 such links at N = 128, 45 of 87 at N = 256 and 36 of 96 at N = 512.
Rule 2 catches some of these channels, so ``LONG_RATIO`` = 0 loses more. At
N = 512, 24 taps at 340 to 363 are clamped on none of 160 links with
``LONG_RATIO`` = 0 and on all 160 at its reset value.

A strong tap wrapped to the end of the response with P = 0 lies in the
tail. When it is about as strong as the main tap it sets Emax above every
E3, so the scan has no hit, and unless the tail holds more than half as
much power above the floor as the taps inside, the link falls to
NOISE_ONLY. With two Rayleigh taps of equal mean power at taps -1 and 0
that is 9% to 25% of the links at N = 64 and 512, at 10 and 30 dB. A
precursor window of CP taps covers such a tap, and at N = 64 at most 9% of
the links then fall to NOISE_ONLY. A channel that lies wholly in the
precursor window is kept by the window, but the scan looks at taps 0 to
CP - 1 only. With every tone used such a channel falls to NOISE_ONLY on
nearly every link (3 taps at -3 to -1 with P = 4, N = 64 and 30 dB, ``make
model MODEL_ARGS="--offset --channels 160"``), and on the standard map 3
taps at -8 to -6 with P = CP = 16 fall to NOISE_ONLY on 31% of the links at
10 dB and on none at 30 dB. A channel that starts a few taps early within
the window puts its first taps among the last N/16, so the first N/16 taps
no longer stand above them, and at low SNR rule 3 can take the link for
noise. On the bit-accurate model with the 12-tap profile 2 samples early,
N = 64, CP = 16 and P = 4, 33.4% of the links fall to NOISE_ONLY with L = 1
at 5 dB (320 links) and 2.9% at 10 dB, against 2.2% at 5 dB with no offset
in double precision.

Rule 7 can flag a clean channel shorter than the prefix LONG at high SNR,
because the estimate's own leakage from the null tones can make the hit CP.
On the bit-accurate model with the 5-tap profile at N = 64, CP = N/8 and
P = 0, 9 of 160 links are flagged LONG with L = CP at 30 dB, 67 at 40 dB and
115 at 50 dB. With CP = 16 and P = 16 the 12-tap profile is flagged on 64 of
160 links at 40 dB and 142 at 50 dB. The flagged links have the same NMSE as
the rest. The accuracy and tap-count figures of the requirements cover 0 to
30 dB.

For example, take N = 64, CP = 16 and P = 0, so the head is taps 16 to 31,
Omega' is taps 16 to 59, ``|Omega'|`` = 44, the middle region is taps 28 to
43, the late region taps 44 to 59, and the first and last N/16 taps are 0 to
3 and 60 to 63. With p = 100 on every tap from 16 to 63, S1 = S2 = 1,600, so
Sfar = 1,600, Sinner = 4,400 and Slast = 400. Taps 0 to 3 at p = 700 and
taps 4 to 15 at p = 100 give Sin = 4,000 and Sfirst = 2,800. The inner
region is flat (2 * 4,400 * 16 = 140,800 against 5 * 44 * 1,600 = 352,000),
Sin * 16 = 64,000 is within 8 * 16 * 1,600 = 204,800, 1,600 * 44 = 70,400
is within 3 * 4,400 * 16 = 211,200, and Sfirst = 2,800 is within Slast + 2
Sfar = 3,600, so rule 3 applies. With taps 0 to 3 at p = 1,000, Sfirst =
4,000 exceeds 3,600. Rule 3 does not apply, neither part of rule 5 does
(the inner region is flat, and the tail holds no power above the floor),
and the scan decides. Raising taps 16 to 31 to p =
2,000 as well gives Shead = 32,000, Sinner = 34,800 and Snoise = 35,200. The
inner region is no longer flat, and 32,000 * 76 = 2,432,000 exceeds 3 * 16 *
34,800 = 1,670,400, so rule 4 applies. A tap of p = 10,000 at tap 62 alone,
with the taps inside at p = 100, gives Snoise - Sinner = 10,300 against 2
Sin = 3,200, so rule 1 applies.

Noise of a link
~~~~~~~~~~~~~~~

Each inverse transform also gives the link's noise per tone, sigma2 =
``Snoise / |Omega| * N^2 / K`` in units of input samples squared, as an unsigned
floating value:

* If Snoise = 0, sigma2 is zero.
* ``ls = bitlen(Snoise)``, ``Dn = |Omega| * K`` and ``ld = bitlen(Dn)``.
* ``Sn = floor(Snoise * 2^(32 - ls))``, which truncates when ls > 32, and
  ``Dn' = Dn * 2^(18 - ld)``.
* ``q = floor(Sn * 4 / Dn')``, which lies in [2^15, 2^17).
* If q >= 2^16 the mantissa is floor(q / 2) and ``x = 1``, otherwise the
  mantissa is q and ``x = 0``.
* The exponent is ``ls - ld - 16 + x + 2n + 2 e_h``. An exponent above 127
  gives the largest value, and one below -128 gives zero.

The same transform gives the link's signal level, Sin / 16 per tone, which
keeps the excision threshold above the estimate's own model error at high
SNR. It is zero when Sin = 0. Otherwise, with ``ls = bitlen(Sin)``, its
mantissa is ``floor(Sin * 2^(16 - ls))`` and its exponent ``ls - 20 + 2
e_h``, clamped as for sigma2. Note that Sin holds the channel taps, whose
power sum equals the mean power per tone because the inverse transform
carries the 1/N factor.

Window and forward transform
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The window keeps taps [0, L) and [N - P, N) of the inverse transform's output
mantissas and zeroes the rest. The forward transform takes them at e_in = e_h
with ``h = min(n, ceil(log2(L + P)) + 1)`` halving stages.

Antenna noise variance
~~~~~~~~~~~~~~~~~~~~~~

When every link of a packet is done, antenna r's noise variance is formed
from the final sigma2 of its links s = 0 to Nss - 1.

* If any of these links has NO_TONES, the variance is the largest value.
* Otherwise, with emax the largest link exponent among the non-zero sigma2,
  ``acc = sum of floor(mant_s / 2^(emax - e_s))`` over the links (zero
  values add nothing), and ``prod = acc * FACT``, where
  ``FACT = floor(2^14 / (G * Nss) + 1/2)`` for the packet's despreading gain
  G. It is 16384 * Nsym / Nss for orthogonal covers, 49152 for Nsym = 3 with
  one stream, 21845 for two streams and 10923 for three.
* If prod = 0 the variance is zero. Otherwise ``lp = bitlen(prod)``, the
  mantissa is ``floor(prod / 2^(lp - 16))`` and the exponent is
  ``emax + lp - 30 + 2 S``, where S is ``OUT_SCALE``.
* An exponent above 127 gives the largest value, and one below -128 gives
  zero.

The result is the power per tone of the noise region in the square of the
output's units. It holds the received noise and the estimate's own error, so
with null tones at high SNR it exceeds the noise. For the 12-tap 50 ns profile
at 30 dB (4x4, four training symbols, three iterations, registers at reset,
SNR as the signal summed over the streams against the noise per receive tone)
and N = 64 on the standard map it is 2.6 dB above the noise on average and up
to 4.6 dB on one antenna, while at N = 512 with eleven null tones at DC and
eleven at the band edge it stays within 0.1 dB (``make model
MODEL_ARGS="--offset --channels 160"``).

Output conversion
~~~~~~~~~~~~~~~~~

The final H_W of a link, mantissa m at exponent e_W, leaves as
``sat16(shift(m, -(e_W + S)))`` on I and Q. A sample whose I or Q saturates
counts once in ``CNT_OUT_SAT``.

Timing
------

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - input
     - one beat per cycle, sustained
   * - output
     - one beat per cycle while the detector is ready
   * - latency at 4x4, four symbols, three iterations, sink idle
     - at most 1,280 cycles at N = 64 and 9,000 at N = 512, from the TLAST
       handshake of the input to the first header beat of its output
