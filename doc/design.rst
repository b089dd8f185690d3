Tundra-CE design
================

The block is eight units that pass every link's iterations through one
shared transform engine (``tce_xform``), with SRAM macros for the raw
training, the work slots and the estimates. What is seen at the ports, and
the arithmetic, are in "Tundra-CE interface specification". The unit ports
are fixed in the RTL, and the shared types are in ``tce_pkg``.

Units
-----

.. code-block:: text

   s_axis --> tce_ingest --raw words--> tce_mem: raw planes (bank)
                   ^                          |
                   +---- LS port <------------+
                   |
   tce_refill <----+ H_LS, known flags
     | feed, 8 samples per cycle, natural order
     v
   tce_xform --8 samples per cycle, block exponent--> tce_mem: slot, or estimate
     |
     +--> tce_tapdet (statistics, scan, decision, noise)
   tce_seq: jobs, slots, iterations, bank moves     tce_out <-- estimate --> m_axis
   tce_csr: APB, shadow and active sets, per-bank copies, counters, interrupts

``tce_top`` instantiates the units and holds no logic beyond the routing of
the engine output and the selection of the PROCESS bank's configuration.

Memories
--------

Every array over 4,096 bits is an ASAP7 macro behind ``tce_ram_sp`` (one
port) or ``tce_rf_2p`` (one read and one write port). Both return read data
one cycle after the read, and the units register it once more before use.

.. list-table::
   :header-rows: 1

   * - Memory
     - Macros
     - Word
     - Address
   * - raw planes
     - 4 per bank, fakeram7_256x256, one per symbol
     - eight tones of one antenna as ``raw_word_t`` (216 bits)
     - antenna * 64 + tone / 8
   * - estimate
     - 4 per bank, fakeram7_256x256, macro m holds links with l mod 4 = m
     - eight tones of one link as ``word_t``
     - (link / 4) * 64 + tone / 8
   * - work slots
     - 8, fakeram7_64x256
     - eight samples of one link as ``word_t``
     - tone / 8 or tap / 8
   * - excision state
     - 1, fakeregfile_128x64
     - 64 tones of one link, bit set when excised
     - link * 8 + tone / 64
   * - engine buffers
     - fakeregfile macros inside ``tce_xform``
     - per design
     - per design

Per-bank records are flops. ``tce_csr`` keeps each bank's configuration,
tone map and training table, ``tce_ingest`` each bank's ``ingest_meta_t`` and
``tce_seq`` each bank's link results, antenna noise variances and flagged
tone counts.

Bank control
------------

``tce_mem`` holds the bank states and the sequence numbers. Each transition
is a one-cycle pulse from its owner and takes effect at the next edge.

.. list-table::
   :header-rows: 1

   * - Pulse
     - From
     - Transition
   * - ``claim``
     - ingest
     - FREE to INGEST (also INGEST to INGEST for a truncating start), new
       sequence number
   * - ``abort``
     - ingest
     - INGEST to FREE, ignored when a claim of the same bank meets it
   * - ``queue``
     - ingest
     - INGEST to QUEUED, after the last raw word and the record are written
   * - ``process_start``
     - seq
     - the oldest QUEUED bank to PROCESS
   * - ``process_done``
     - seq
     - PROCESS to READY, after every result is stored
   * - ``drain_start``
     - out
     - the oldest READY bank to DRAIN
   * - ``release``
     - out
     - DRAIN to FREE, driven by the TLAST handshake itself

Start of packet
~~~~~~~~~~~~~~~

Ingest registers each beat. A start of packet accepted at edge s is decided in
the following cycle, from ``i_active_cfg`` and the bank states after edge s,
and ``claim`` (which is also csr's ``commit``) is high in that cycle. At edge
s + 1 the bank becomes INGEST and csr copies the active set into it. The
bank's configuration is therefore on ``o_bank_cfg`` from edge s + 1 on. An
apply that completes at edge s or earlier is in the copy, and one at edge s +
1 is not, as the specification requires. A release by the TLAST handshake at
edge s is seen, since it takes effect at edge s.

Least-squares port
~~~~~~~~~~~~~~~~~~

A request names an antenna, a stream and a group of eight tones. Ingest reads
that antenna's word from all four raw planes of the PROCESS bank, despreads
with the bank's coefficients and returns ``V`` for the eight tones and their
known flags (used, and erased in no symbol) exactly ``LS_LATENCY`` cycles
after the request. Requests can come every cycle.

Jammed-tone detector
~~~~~~~~~~~~~~~~~~~~

The detector sits in ingest (``tce_ingest_detect``) and is left out with
``EXCISION_EN`` = 0. While a packet arrives, ingest squares the 12-bit I and
Q of every sample and adds the powers of used, unerased samples into Psum
and their number into Nsamp, per antenna in the bank's record. These two
stay inside ingest and are cleared by the claim with the rest of the record.

When the sequencer pulses ``detect_start``, the detector takes the raw read
port for two scans of the PROCESS bank, one request per cycle. The first
reads every group of antenna 0, then of antenna 1 and so on, and adds the
kept tones into Nkept and Pkept. The second reads the groups in the order
N/8 - 1, 0, 1, ..., N/8 - 1, 0, every antenna of a group in consecutive
cycles, and shifts each word into its antenna's window of three groups. The
middle group is then tested, and its raised bits are ORed over the antennas
into one row. When the last antenna of a group is tested, the row is written
into the flag file, and each antenna's K, flagged count and last known tone
are updated from the row and its own known bits. K starts from the record's
known count. Both scans take the known bits from the raw words' unknown bits,
never from the LS port.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - read, 2 cycles
     - the raw words of all four planes (``RAW_RD_LATENCY``)
   * - square
     - 64 squares of 13-bit values, zero for planes at or above Nsym, and the
       known bits
   * - pair, tone
     - Ptone of each tone, two adder levels and then one
   * - censor
     - Ptone * Nsamp
   * - kept
     - compare with 4 Nsym Psum, formed once at the start
   * - quarter, sum (first scan)
     - kept sum and count of the word in two halves, then into Pkept and
       Nkept. After an antenna's last word, GAMMA * Pkept in two more stages
   * - window (second scan)
     - shift into the antenna's window
   * - quad, near
     - four-tone sums of kept power and count either side, then Pnear and
       Nnear of the eight middle tones
   * - product
     - Ptone * Nkept, GAMMA * Pnear and Ptone * Nnear
   * - raise
     - both compares, the known bits and Pkept > 0, ORed into the row
   * - share, count
     - flag file write, then the flagged count and the highest known tone
       left of each antenna. K, the flagged count and the last known tone
       are updated, and the done pulse follows

The window, quad, near, product and raise stages form their own module,
``tce_ingest_detect_near``. It takes the kept stage's tag and the power, kept
bit and known bit of all eight lanes, holds the four antenna windows, and
returns the raised bits of the tested word with its tag and known bits.
Nkept, GAMMA * Pkept and the live bit of each antenna come in from the first
scan's stages, which stay in ``tce_ingest_detect`` with the request
sequencer, the front end, the rows, the flag file and the per-antenna
results. The boundary lets the neighbour sums of all eight lanes be laid out
in one run (README, "Layout"). It costs about 560 cells and 113 ps of slack
before placement. With it the detector is 144,281 cells and its worst setup
slack +201.6 ps, against 143,720 cells and +314.8 ps for the same logic in
one module (``make synth UNIT=tce_ingest``).

The scans issue Nrx N/8 + Nrx (N/8 + 2) requests from the cycle after
``detect_start``, and the done pulse comes exactly Nrx (2 N/8 + 2) + 14
cycles after ``detect_start``, 86 cycles at 4x4 and N = 64 and 534 at N =
512. The second scan's first test of antenna r comes well after the first
scan has formed GAMMA * Pkept of that antenna, even with one antenna, so the
scans run back to back.

The flag file holds one row of eight bits per group, 64 rows, with no reset.
A mask, cleared by ``process_start`` and set with the done pulse, lets the
LS port read it. While the mask is set, the row of the requested group is
read in the cycle after the request and clears the returned known flags of
the flagged tones, so ``LS_LATENCY`` stays 4. The rows below N/8 are written
by the second scan before the mask is set, and a link never asks for a group
at or above N/8, so stale rows are never read.

Engine
------

``tce_xform`` takes a block of N/8 words on consecutive cycles with the tag on
the first, and returns it in natural order starting at ``tag.start_word`` and
wrapping, on N/8 consecutive cycles, with ``o_word`` naming each word and the
block exponent on ``o_exp``. Blocks may follow each other with no gap, in any
mix of directions, and may also have gaps between them. The first output
word leaves at most 2 * N/8 + 32 cycles after the first input word, and never
before the last input word has entered. ``i_n_log`` changes only while
``o_idle`` is high.

The engine is built as eight single-path delay-feedback lanes running the
per-lane transform on each stride-8 sequence, seven cross-lane twiddle
multipliers, the radix-8 butterfly across the lanes and the reorder buffer,
eight fakeregfile banks with a skewed layout so that a column write and a row
read each touch every bank once. Smaller N enter the lanes further down the
delay chain. The first output word leaves 33, 53, 86 and 151 cycles after the
first input word at N = 64, 128, 256 and 512 (``make test``, ``tb_xform``).

The top routes each output word by its tag: inverse blocks and non-final
forward blocks go to the slot ``tag.slot`` at ``o_word``, and final forward
blocks go to the estimate of ``tag.link``. Inverse blocks also go to
``tce_tapdet``.

Jobs
----

``tce_seq`` keeps a record per link (iteration, slot, K, last known tone, L,
flags, exponents, sigma2, excision level, excised count) and drives
``tce_refill`` with jobs. The excision level is the larger of sigma2 and the
signal level of the last inverse transform, and an excision job carries it in
``job.sigma2``.

.. list-table::
   :header-rows: 1

   * - Job
     - Channel
     - Reads
     - Produces
   * - ``JOB_EXCISE``
     - LS
     - LS port, slot (port 2), excision state
     - updated excision state, and an ``excise_result_t``
   * - ``JOB_IFFT``
     - LS
     - LS port, slot (port 0) in refill mode, excision state
     - an inverse block to the engine with ``start_word`` = CP/8
   * - ``JOB_FFT``
     - FFT
     - slot (port 1)
     - a forward block of the windowed taps

A job is accepted by the valid and ready handshake of its channel. Refill
sends blocks to the engine in the order their jobs were accepted, the LS
channel's first when both are accepted in one cycle, and never overlaps two
blocks. It launches each block's reads exactly the feed latency ahead of
the block's span on the engine input, so that a block can follow the
previous one with no gap. An excision pass can run while a forward feed
runs, because they share neither the LS port nor a slot.

The excision state of a link is read only after its first excision pass of
the packet has written it. The first pass treats the state as all clear, so
the register file needs no clearing between packets.

Link loop
~~~~~~~~~

Before the first link starts, the sequencer loads the packet's figures from
the PROCESS bank, K and the last known tone of each antenna included. When
``EXCISION_EN`` = 1 and the bank's ``GAMMA`` is not zero, it then pulses
``detect_start`` and waits for the detector's done pulse without offering a
job. The detector's K and last known tone then replace the record's, and an
antenna left with K = 0 starts its links as NO_TONES. The bank's flagged
counts are kept for the header, and are zero when the detector did not run.
With ``GAMMA`` = 0 the links start in the cycle after the figures are
loaded, as they would without a detector.

For each link with K > 0, in iteration i:

1. When i > 1 and excision is enabled with ``BETA`` not zero, an excision
   pass. If K becomes 0 the link ends with NO_TONES.
2. The inverse feed, interpolating in iteration 1 and after a pass that
   excised, and refilling otherwise.
3. The engine output goes to the link's slot and to tapdet, which returns the
   decision a few cycles after the last tap, and the noise with the signal
   level after the divider.
4. The forward feed reads the window from the slot.
5. The engine output goes back to the slot, or to the estimate in the last
   iteration.

The link loop runs exactly Niter times. The job and tag field ``iter``
holds i - 1. Refill reads the excision state from the second pass of a link
on (``iter`` of 2 or more) and in every inverse feed after the first.

Eight slots let eight links be in flight. The sequencer starts links in
order, gives each a free slot, and frees the slot when the final forward
block leaves the engine. It keeps the engine input busy by choosing among the
links whose next job is ready. At N = 64 the engine stays busy only if one
loop takes at most about 128 cycles, the engine time of eight links with two
blocks of N/8 cycles each (8 * 2 * 8). A loop with an excision pass takes a
little longer, which the latency figures of the specification absorb.

Tapdet's divider takes 10 cycles a request and queues at most 8, while at
N = 64 an inverse block can end every 8 cycles. The sequencer therefore
keeps a noise credit. It counts each inverse job from the cycle it offers it
to refill until the job's noise result returns, and it offers no inverse job
while 9 are owed. At most 9 blocks can then wait in tapdet, which the queue
and the divider hold. The count includes blocks still in refill and the
engine, so it does reach 9 in ordinary packets at N = 64. In the cases that
existed before the credit, the hold moved no engine block and changed no
cycle count.

When every link is done and every final noise is in, seq starts tapdet's
antenna noise step, stores the results in the bank's record and pulses
``process_done``. A new bank starts only when the engine is idle, because its
N may differ.

Output
------

``tce_out`` takes the oldest READY bank, sends the six header beats from the
bank's records, then walks the tone map's used tones in increasing order,
reading the four estimate macros at one address per tone and beat. It
converts each link to the output format, counts saturated samples and sends
one beat per cycle while the detector is ready. Beats pass a seven-stage read
and conversion pipeline into an eight-entry FIFO, and a credit count stops
issue before the FIFO could overflow, so a stall never loses a read in flight.
The next used tone is found one tone ahead from a mask over the 64 groups of
eight tones, so null regions cause no bubble. The TLAST handshake releases the
bank and hands the packet figures to csr, and the next packet's header starts
about nine cycles later.

Timing rules
------------

At 320 MHz the period is 3.125 ns. A 16 x 16 multiply or a 32-bit add fills a
stage. Macro outputs are registered before use. No stage holds an adder
tree, a barrel shifter and a compare together. Every general twiddle multiply
in the engine has a register before and after it.

Clock tree at the macros
~~~~~~~~~~~~~~~~~~~~~~~~

The RAM clock pins sit at a macro corner, so the macro placement decides how
far the clock tree must reach them. The first layout attempt of ``tce_mem``
had 2 um halos, and the macro placer left the clock pins against the die
edge and in 4 um channels closed to standard cells. The tree then drove
four macros from one buffer up to 190 um away (366 ps of wire and an 871 ps
slew at BC into ``g_slot[2]``). The macro clock arrived at 530 to 1,110 ps
at BC, up to 515 ps after the earliest register and 200 ps after the
latest, while the registers saw 600 to 910 ps at BC (850 to 1,200 ps at
WC). A path from one of the unit's own registers to a macro failed hold by
200 ps at BC, and a layout of the whole block would show the same skew. The
port delays of that run also counted from the clock source, so every path
from an input port lost the registers' insertion delay, and hold on the
ports into the slot and excision macros ended at -1,088.2 ps (WC).

The second attempt spaces the macros 16 um apart with only the 2 um next to
each closed, so the clock buffers of the RAM pins sit in the channels. Its
macro clock arrives at 590 to 810 ps at BC, inside the registers' 610 to
1,050 ps, and hold repair needed 900 buffers. Its registers see the clock
over a wider range than the 600 to 910 ps of the first placement, which is
left as it is. It routed clean with hold at +12.6 ps at BC (``make pnr
UNIT=tce_mem``).

Integration
-----------

This section is for the team that places ``tce_top`` in a chip. The ports,
the reset, the registers and their timing are specified in "Tundra-CE
interface specification", and we do not repeat them here.

Clock and reset
~~~~~~~~~~~~~~~

The block has one clock domain. Every flop takes the rising edge of
``i_clk``, and the block contains no clock gate, latch or synchronizer. The
reset, how long it is held and what the outputs do during and after it are
specified in "Reset" of the interface specification. In a chip, ``i_rst_n``
therefore comes from a reset synchronizer in the ``i_clk`` domain. The
testbench runs resets of one to eight cycles in every bank state
(Verification, "Test cases").

The memories are not reset and are never initialized. The top-level tests
start from random flop and memory contents (Verilator's random initial
state) and match the model on every output beat. No four-state
simulation has run a packet through the block, so we have not checked that
an unwritten word read as X stays out of the results.

Memory macros
~~~~~~~~~~~~~

The wrappers of "Memories" pick an ASAP7 macro from the depth and width
they are given. The default build has 51 macros (``make synth``).

.. list-table::
   :header-rows: 1

   * - Macro
     - Wrapper
     - Instances
     - Holds
   * - fakeram7_256x256
     - ``tce_ram_sp``
     - 16
     - raw planes and estimate, four of each per bank
   * - fakeram7_64x256
     - ``tce_ram_sp``
     - 8
     - work slots
   * - fakeregfile_32x46
     - ``tce_rf_2p``
     - 18
     - delay lines of the two longest delay-feedback stages of
       ``tce_xform``, eight lanes and one tag line each
   * - fakeregfile_128x64
     - ``tce_rf_2p``
     - 9
     - excision state (one) and the reorder buffer of ``tce_xform`` (eight)

``syn/config.mk`` also lists fakeregfile_64x64, but no instance maps to it.
The LEF and Liberty views are those of the ASAP7 platform, and their Verilog
views are black boxes.

The read output of ``tce_ram_sp`` is undefined after a write or an idle
cycle. ``tce_rf_2p`` has its write and read ports on the same clock, and a
read of the word written in the same cycle is undefined. No unit uses a
write mask or relies on a read output holding its value. A chip team that
moves to its own memories therefore changes only the macro instances in the
synthesis branch of the two wrappers and keeps this behaviour. Each wrapper
also holds a simulation model of it, used when ``SYNTHESIS`` is not
defined, and the netlist checks use the macro models in
``dv/tb/tce_nl_macros.v``.

Timing at the ports
~~~~~~~~~~~~~~~~~~~

The block is timed at 3,125 ps (320 MHz) with ``syn/constraint.sdc``,
whose rules the README gives under "Layout". At the ports it leaves the
logic outside the block these shares of the period.

.. list-table::
   :header-rows: 1

   * - Ports
     - Outside logic, at most
     - Outside logic, at least
   * - every input but ``i_clk``, ``i_rst_n`` included
     - 937.5 ps from the clock edge to the input
     - 156.25 ps, the earliest an input may change after the edge
   * - every output
     - 937.5 ps from the output to the capturing register, setup included
     - 156.25 ps beyond the capturing register's hold time

Every output is formed from registers alone (through the output FIFO's
read select, and an AND-OR for ``o_irq``), so no input reaches an output
without passing a register.

Once the clock tree is built, the flow counts the port delays from the
clock at the block's registers, inputs from the register that the clock
reaches first and outputs from the one it reaches last (README, "Layout").
The chip's registers on the far side of each port must therefore see the
clock at the same time as the block's registers, and any skew between them
comes out of the outside share. Setup on the ports is optimistic by up to
the spread of the block's clock tree, which the README's known issues give
for ``tce_mem``.

The units were laid out one at a time, whole or as their submodules,
against the same port delays, and the block has never been laid out as one
floorplan. The paths between units are checked by ``make boundary`` on the
synthesized netlist without wires (README, "Layout"). A layout of the whole
block is therefore the first to time the wires between units and hold
across a unit boundary.

Parameters and builds
~~~~~~~~~~~~~~~~~~~~~

The two parameters of ``tce_top`` are described under "Ports" in the
interface specification. A value outside the ones listed there stops
elaboration with an error. The make targets name three builds.

.. list-table::
   :header-rows: 1

   * - Build
     - Parameters
     - Macros
     - Run through
   * - ``default``
     - ``EXCISION_EN`` = 1, ``NUM_BANKS`` = 2
     - 51
     - ``make lint``, ``make elab``, ``make test``, ``make synth``,
       ``make pnr``, ``make netlist``
   * - ``no_excision``
     - ``EXCISION_EN`` = 0
     - 51 in the RTL, which keeps the excision state file
     - ``make lint``, ``make elab``, ``make test``
   * - ``one_bank``
     - ``NUM_BANKS`` = 1
     - 43 in the RTL, without the second bank's eight fakeram7_256x256
     - ``make lint``, ``make elab``, ``make test``

Only the default build is synthesized and laid out. ``ID`` and ``VERSION``
read the same in every build, so software cannot tell the builds apart
and must be built for the one it runs on.

Files
~~~~~

The file lists name files relative to the repository root, so the tools
must run from there. Packages come before the files that import them.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``rtl/tce_top.f``
     - the whole block: ``tce_pkg``, the two RAM wrappers, every unit list
       and ``tce_top``
   * - ``rtl/tce_<unit>.f``
     - the files of one unit, without ``tce_pkg`` and the wrappers, which
       are read first (as the flow configuration does for a unit run)
   * - ``rtl/tce_lint.vlt``
     - Verilator waivers, each with its reason
   * - ``syn/constraint.sdc``
     - clock and port delays
   * - ``sw/tce_regs.h``
     - register offsets, reset values, fields, cause and state codes and
       the output header fields, as C99

Synthesis must define ``SYNTHESIS``, which selects the macros in the
wrappers and leaves out the assertions. Without it the wrappers use their
simulation models. The RTL is read by Verilator, slang and Yosys
(``read_slang``). Icarus Verilog does not parse the package (Verification,
"Netlist checks").

Software bring-up
~~~~~~~~~~~~~~~~~

The block decodes 12 address bits, so it takes a 4 KB APB window.
``sw/tce_regs.h`` gives byte offsets from the window's base and leaves the
bus access to the software. Its ``_RESET`` values are those of the shadow
registers, ``TCE_ID_VALUE`` and ``TCE_VERSION_VALUE`` are the two constant
registers, and every other register and table word resets to zero
("Registers" in the interface specification).

After reset the tone map is empty. A packet that starts before the first
``APPLY`` runs at the reset configuration (4x4 at N = 64) and leaves as its
six header beats alone, with every link flagged NO_TONES and LOW_CONF set
(``reset_alone`` sends one). Software brings the block up in this order:

1. Release reset and read ``ID`` (0x54434531) and ``VERSION`` (0x00010000,
   release 1.0).
2. Write ``TONE_MAP``, ``TRAINING`` and every configuration register whose
   reset value does not suit. A write with a value out of range gets
   PSLVERR and changes nothing ("Errors on APB" in the interface
   specification). Cross-field limits are checked only when a packet starts
   ("Configuration conflicts" in the same document).
3. Write ``APPLY`` in ``CTRL``. A packet whose start is accepted at or
   after the edge that completes this write uses the new set.
4. Clear ``IRQ_STATUS`` and write ``IRQ_ENABLE``, which acts at once.

For example, 4x4 at N = 64 with CP = 16, four symbols, three iterations
and tones 1 to 26 and 38 to 63 used:

.. code-block:: c

   tce_write(TCE_CFG0, tce_cfg0(0, 0, 4, 4, 4, 3));
   tce_write(TCE_TONE_MAP(0), 0x07FFFFFEu);
   tce_write(TCE_TONE_MAP(1), 0xFFFFFFC0u);
   for (uint32_t w = 0; w < TCE_TRAINING_WORDS; w++)
       tce_write(TCE_TRAINING(w), training[w]);
   tce_write(TCE_CTRL, TCE_CTRL_APPLY);
   tce_write(TCE_IRQ_STATUS, TCE_IRQ_ALL);
   tce_write(TCE_IRQ_ENABLE, TCE_IRQ_DONE | TCE_IRQ_ABORT | TCE_IRQ_DROP);

Here ``tce_write`` is the software's own APB write and ``training`` its
table of quadrants, 16 tones to a word. The configuration can be changed
the same way while packets run, because each packet keeps the set it
started with ("Shadowing and apply" in the interface specification).
Header beat 0 of each output packet repeats the configuration fields it ran
with.

Software that does not take the interrupt polls ``IRQ_STATUS``. DONE is
set by each output packet and LOW_CONF by one with a low-confidence link.
ABORT and DROP come with a cause in ``LAST_CAUSE`` and its counter, and
STRAY with a count in ``CNT_STRAY``. Before a reset that must not lose a
packet, software stops the tone source and waits until ``STATUS`` reads
zero, when both banks are FREE.
