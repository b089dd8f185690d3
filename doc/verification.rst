Verification
============

Every top-level test compares the block with one transaction-level reference
model in Python (the ``tcemodel`` package in ``dv/model``). The model is
written from the interface specification alone. It holds the register file,
the ingest checks, the bank bookkeeping and the output packet layout, and it
runs the estimator in bit-accurate arithmetic, so the testbench can compare
every output beat exactly. The same estimator also runs in double precision,
which is what the accuracy figures are measured against.

How the pieces fit
------------------

A test case is a JSON file in ``dv/tests/cases``. It lists steps such as a
configuration, a packet with a given channel and fault, an idle gap or a
register access. The generator walks the steps through the model and writes
two files for the testbench: ``script.txt``, the commands that the tone
source, the APB master and the sink execute in order, and ``expected.txt``,
the output packets that the sink must receive. Received packets are compared
beat for beat, and every APB read, poll, latency figure and interrupt check in
the script is a check of its own. The ``PKT`` line of an expected packet can
name the detector events that the model found in it (``detected``,
``shared``, ``saturated`` and ``no_tones``, see "Cover points"), and the
scoreboard counts such an event only when every beat of that packet matched.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``fixed``
     - the bit-exact primitives: rounding, the transform, the tap decision,
       link noise, despreading, interpolation, excision, output conversion
   * - ``algo``
     - one link's iterations in bit-accurate and double-precision
       arithmetic, least squares and the conventional estimator
   * - ``packet``
     - the block at transaction level: registers, apply, ingest checks,
       banks, counters, interrupts and the output beats
   * - ``stim``
     - seeded channels, received training, input beats and malformed
       training
   * - ``gen``
     - case files to ``script.txt`` and ``expected.txt``
   * - ``nmse``
     - accuracy, tap-count and interference tables
   * - ``selftest``
     - checks of ``fixed`` against NumPy and exact arithmetic

The model is untimed, so a case must not depend on when the block finishes a
packet. The generator refuses a case that does. A start of packet that would
find no free bank while the sink runs gets a ``WAITOUT`` in front of it, and a
drop with NO_BANK is only written with the sink stopped (``SINK 0``) and a
``POLL`` on ``STATUS`` that shows the banks held. Packet counters and the DONE
and LOW_CONF bits are read only after the packets they count have left, and an
idle gap must stay at least four cycles away from ``IDLE_LIMIT``, unless it
is marked exact. The script counts such a gap to the cycle, so a case can put
it one cycle below the limit or on it. A reset with packets still inside the
block marks them optional. It needs a stopped sink, or ``cuts_output`` with
the sink running.

The ``PKT`` line of an optional packet gives the reset that made it optional,
counting the resets of the script from 1 (``PKT OPTIONAL 2`` for the second).
The script player tells the scoreboard as it starts each reset. At the first
edge of that reset the scoreboard drops from its queue every optional packet
of the reset that has not left whole, and a packet cut part way is discarded
too. An optional packet that left whole before the reset is compared like any
other. A required packet is never dropped, so one still missing at the reset
is a failure, and so is a received packet that differs from the next one in
the queue. No case reaches the match of an optional packet that left whole,
because the generator refuses a reset while the oldest packet may have
left, and no case triggers the failure for a missing required packet.

The model lets a finished packet leave at the next ``WAITOUT``, so the
generator also keeps track of when the packet could really have left. Its
TLAST handshake needs one edge with the sink ready for each of its output
beats, all after its last input beat, and packets leave in order. The
generator counts the script's edges from that beat: one per ``BEAT``, two per
APB access and the count of an ``IDLE``. It counts none while the sink is
stopped or a ``SYNCLAST`` holds the TLAST beat of the packet ahead, and one
more for the edge after a ``SINK 0``, whose draw was already made. A
``POLL``, ``WAITOUT`` or ``TRACE`` with the sink running may let any packet
leave. A ``LATCHECK`` right after the packet's own last beat returns within
three edges of its first header beat, so it counts three for that packet. A
packet may have left once the count comes within two edges of its beat
count. While the
oldest packet may have left, these steps are refused, because their outcome
then depends on when it did:

* a ``sink`` step to 0 percent, since the model could not tell which banks
  stay held,
* a CLEAR_COUNTERS, or a write of one to DONE (or to LOW_CONF when such a
  packet has a low-confidence link), in any form, since the packet's marks
  could land before or after the clear,
* a ``reset``, with or without ``cuts_output``, since the scoreboard counts
  a packet that left whole and a later ``WAITOUT`` would then end early,
* a packet with ``at_release`` while more than one packet is out, since
  ``SYNCLAST`` would hold the TLAST beat of a later packet (with one packet
  out it is accepted, because ``SYNCLAST`` then finds no TLAST beat and the
  case fails),
* a ``STATUS`` read of a claimed bank, or a ``status_trace`` or
  ``drain_release``, when an older packet's bank, lower than the one the
  model claimed, may have been free at the claim.

A synchronized read of a packet counter is refused in the same state, and a
synchronized read of ``IRQ_STATUS`` leaves DONE and LOW_CONF out. The
self-test of the model generates a small case of each refused kind and
checks the refusal, and one of each safe form (sink stopped before the
packet, a step right after the last beat, everything waited out) and checks
that it generates.

With one packet out, a case with ``at_release`` relies on the block's own
processing time. In ``release_claim_one_bank`` the header-only packet E has
six output beats, and the 19 register writes before the release give the
sink 38 edges, so the case passes only because the block takes longer than
that to process E. ``release_claim_header_only`` runs the same release with
the writes before E.

Two script commands tie an input beat to one edge. ``APBWSYNC`` starts an APB
write so that it completes a given number of edges before the handshake of
the next ``BEAT``, or after it for a negative number, and the testbench checks
that the two landed that far apart. ``SYNCLAST`` makes the sink hold back the
TLAST beat of the packet now leaving until the next ``BEAT`` is presented, so
the TLAST handshake and that beat's handshake share one edge, and the
testbench checks that they did. The two can tie a write, a TLAST handshake
and a start of packet together. ``APBWRESET`` starts an APB write and a reset
together, in the write's setup or access phase. The generator takes the
release before the start of packet, and an apply or any other write before
the beat when it completes on the beat's edge or earlier. A counter or status
clear is placed against each event by the edge at which the interface
specification records it (the handshake edge for an output packet released
by ``SYNCLAST``, one edge after the beat for a stray, and one edge per cause
from there), with the clear winning on a counter and the event on a status
bit when the two meet. Every bit of every read is then
decided, so no case needs ``mask`` for such a write.

Three more commands read on an exact edge. ``APBRSYNC`` is the read
form of ``APBWSYNC``: its number counts the edges from the one at which the
read's setup phase begins, which is the edge whose values it returns, to the
handshake of the next ``BEAT``. The generator takes the value before the
beat for a read that looks at the beat's edge or earlier, and the value
after it from the edge that records the beat's events. ``TRACE`` reads
``STATUS`` back to back until one bank reads DRAIN or FREE and keeps the
bank's state by the edge each read saw, counted from the last input beat.
Because an APB access takes two edges, one trace sees every other edge, so a
case runs the same packet twice from reset, once with one idle cycle in
front of the trace, and ``TRACECHECK`` then judges both traces together. A
read that disagrees with an earlier trace on the same edge fails, and
``TRACECHECK`` needs READY on exactly one edge r, with INGEST, QUEUED or
PROCESS before it and DRAIN at r + 1 and after.
This relies on the two runs taking the same number of cycles, which holds
because the run length of a packet never depends on its data, and the
check of agreement on shared edges would show it if it did not.

``APBRRESET`` is the read form of ``APBWRESET``. A read whose access phase
ends on the first reset edge must return the value the model had before the
reset, and one that the reset meets in its setup phase must return the reset
value at the second edge after release. PRDATA and PSLVERR are checked low
at every edge from the one after the first reset edge to the first edge
sampled high. The testbench leaves the bus as soon as a read completes on
the first reset edge, because an APB master that kept PSEL and PENABLE high
would present the block with a new access at the first edge sampled high.

``RESETHOLD`` runs a reset while the tone source keeps a beat on the bus,
as a source outside this reset domain can. The next ``BEAT`` is held valid
from the first reset edge, or, with the lost flag set, completes on that
edge, where the reset wins, and the ``BEAT`` after it is held. The reset
runs its own count of cycles, and the testbench checks that the lost beat
completed on the first reset edge and that the held beat was taken exactly
at the second edge after release. While it runs, ``a_in_quiet_reset`` is
off and ``a_in_hold_reset`` checks that the held beat keeps TVALID, TDATA,
TUSER and TLAST through the reset. ``a_in_ready_reset`` and
``a_in_release`` check TREADY low after every reset edge and at the first
edge sampled high in every case. The model drops the lost beat and takes
the held one after the reset as any other beat. Any other command between
``RESETHOLD`` and its beats fails the case. A start of packet held this way
starts a packet at the reset configuration, whose tone map is empty, so the
output shows the held beat's samples only through the header's saturated
and erased counts. The generator and the testbench refuse a held beat
whose reset also meets an APB write.

A failing check names the line of ``script.txt`` that was running.

A case that names several builds runs on each of them, so the generator
models every listed build and stops with an error if their scripts or
expected packets differ.

Stimulus
--------

Channels are Rayleigh with sample-spaced taps whose power falls as
exp(-t * 50 ns / tau) for the 5-, 8- and 12-tap profiles (tau of 20, 30 and
50 ns). The profiles keep their tap counts at every N. The standard tone map
uses bins 1 to 26N/64 and N - 26N/64 to N - 1, and null tones carry noise
only. The received tones are quantized to 12 bits with the signal rms at
full scale divided by the backoff (8 unless a case sets it), summed over the
streams, and saturated at the rails. The SNR is the ratio of signal to noise
power per receive tone. A timing offset rotates the impulse response, so its
first taps land at the end. Antennas at or above Nrx carry unrelated samples,
which the block must ignore.

Case files
----------

The runner reads ``builds``, ``seed``, ``watchdog`` and ``known_issue``.
The other keys belong to the generator, which also reads ``known_issue``.

.. list-table::
   :header-rows: 1

   * - Key
     - Meaning
   * - ``builds``
     - any of ``default``, ``no_excision`` and ``one_bank``
   * - ``seed``
     - stimulus seed, also the seed of the sink's stalls
   * - ``watchdog``
     - cycle limit of the run, 2,000,000 when absent
   * - ``known_issue``
     - why the model misses the case's own ``expect_links``. A miss is then
       recorded instead of failing generation, and the case runs as any
       other (see "Running")
   * - ``description``
     - what the case is for
   * - ``steps``
     - the list of steps below, run in order

.. list-table:: Steps
   :header-rows: 1

   * - ``op``
     - Keys
     - Effect
   * - ``reset``
     - ``cycles``, ``cuts_output``, ``write`` (``addr``, ``data``,
       ``strb``, ``phase``), ``read`` (``addr``, ``phase``, ``mask``),
       ``source``
     - reset, then the model's reset values. With ``write``, the reset
       starts in the setup phase of that write, which then completes after
       the reset and acts, or with ``phase`` ``access`` on the edge that
       completes it, where the reset wins. With ``source`` the next beat is
       on the bus during the reset (see ``RESETHOLD``). ``held`` presents it
       after the first reset edge and needs two cycles or more.
       ``streaming`` presents it with the reset, so it completes on the
       first reset edge and is lost, and holds the beat after it.
       ``read`` does the same with a read (see ``APBRRESET``).
   * - ``config``
     - ``n_log``, ``cp_eighth``, ``nrx``, ``nss``, ``nsym``, ``niter``,
       ``precursor``, ``lmin``, ``out_scale``, ``beta``, ``long_ratio``,
       ``gamma``, ``sigma2_floor`` ([mantissa, exponent]), ``idle_limit``,
       ``cover``,
       ``tone_map`` (``standard``, ``random`` with ``density``, ``none``,
       ``{"band": [first, last]}`` or 16 words), ``training`` (``random``
       or 32 words), ``slice``, ``apply``
     - writes CFG0 to CFG2 and the named registers and tables (CFG3 only
       with ``gamma``), then APPLY unless ``apply`` is false. ``slice``
       keeps only part of the writes. A band map uses tones first to last
       and N - last to N - first.
   * - ``write``, ``read``
     - ``addr`` (number or register name), ``data``, ``strb``, ``err``,
       ``mask``
     - one access, the expected result taken from the model. ``err`` is
       what the case expects and is checked against the model. A read
       compares only the bits set in ``mask``.
   * - ``read_all``
     - none
     - reads every register and table word
   * - ``write_range``
     - ``addr``, ``first``, ``last``, ``err``
     - writes every value from ``first`` to ``last`` and reads each back
   * - ``apply``, ``clear_counters``
     - none
     - writes CTRL
   * - ``packet``
     - ``kind`` (``channel``, ``noise``, ``railed``, ``tones``),
       ``channel`` (``taps``, ``offset``, ``extra`` as [delay, amplitude]
       pairs, ``equal``, ``delays``, ``powers``, ``mean_power``),
       ``snr_db``, ``backoff``,
       ``rms``, ``interferers``
       (``tones``, ``level_db``, ``signs``, ``antennas``), ``erase``
       (``antenna``, ``symbols``, ``tones`` or ``fraction``, ``except``),
       ``level`` and ``set`` (``antennas``, ``symbols``, ``tones`` or
       ``every``, ``value``), ``rail_antennas``, ``rail_values``,
       ``abort`` (``cause``, ``at``, ``tail``, ``step``), ``cut``, ``gaps``
       (``after``, ``cycles``, ``exact``), ``during``, ``latency``,
       ``at_release``, ``write_with_sop`` (``addr``, ``data``, ``strb``,
       ``offset``), ``read_with_sop`` (``addr``, ``offset``, ``mask``),
       ``read_with_beat`` (``beat``, ``addr``, ``offset``, ``mask``),
       ``write_with_beat`` (``beat``, ``addr``, ``data``, ``strb``,
       ``offset``),
       ``excise_every_pass``, ``excise_last_pass``, ``expect_flagged``,
       ``expect_raised``, ``expect_no_tones``, ``faded``, ``weak``
       (``antennas``, ``rms``), ``label``
     - one packet with the active configuration. ``abort`` tampers with beat
       ``at`` (``first``, ``middle``, ``before_last``, ``last`` or a number)
       and keeps the ``rest``, ``none`` or a number of the beats after it.
       ``cut`` sends only the first beats. ``gaps`` and ``during`` put idle
       cycles or further steps after a beat. An interferer reaches every
       antenna, or those in ``antennas``. It takes a random phase on each
       symbol and antenna, or with ``signs`` one phase per antenna times a
       factor per symbol (one list for all antennas, or one list per
       antenna). ``faded`` gives each interferer tone a Rayleigh gain per
       antenna, fixed over the symbols. ``excise_every_pass`` makes
       generation fail unless every link of the packet excises a tone in
       every iteration after the first.
       ``excise_last_pass`` (a string of 0 and 1, link 0 first) relaxes the
       last iteration to exactly the links marked 1. ``rail_antennas`` puts
       every sample of those antennas at the two ``rail_values`` (the rails
       unless given). A tone gap or duplicate moves the index by ``step``
       (2 unless given). ``at_release`` sends the start of packet on the
       edge of the oldest output packet's TLAST handshake, and
       ``write_with_sop`` completes a write ``offset`` edges before the
       start of packet. ``read_with_sop`` begins a read's setup phase
       ``offset`` edges before the start of packet. ``read_with_beat`` and
       ``write_with_beat`` do the same for the beat ``beat`` (a number, a
       name as in ``abort``, or ``abort`` for the aborting beat), and each
       takes a list with one access per beat. ``STATUS`` may be read only in
       the fields of FREE and INGEST banks.
       The ``tones`` kind sends fixed samples with no
       channel or noise: ``level`` ([I, Q]) on every sample, then each
       ``set`` entry's ``value`` on its tones (or on the tones k with k mod
       ``every[0]`` in ``every[1]``). ``equal`` gives every link ``taps``
       equal real taps. ``delays`` puts the Rayleigh taps at those delays
       instead of the profile, with mean powers in the ratio of ``powers``
       (equal unless given) and a total of one. ``mean_power`` gives every
       Rayleigh tap exactly its mean power and a random phase instead, so
       that no link is in a fade. ``weak`` replaces every
       sample of the listed antennas with Gaussian noise of ``rms`` LSB
       (0.25 unless given) in I and in Q, rounded to integers.
       ``expect_flagged`` (four counts before the header's saturation),
       ``expect_raised`` (the tones each antenna raises by its own test)
       and ``expect_no_tones`` (a string of 0 and 1, link 0 first) make
       generation fail unless the model flags and raises that many tones
       on each antenna and ends exactly those links with NO_TONES.
   * - ``expect_links``
     - ``flags``, ``flags_not``, ``taps``, ``taps_max``
     - makes generation fail unless every link of the last packet step's
       estimate carries exactly the flag ``flags`` (``LONG``, ``EXCESS``,
       ``NOISE_ONLY``, ``NO_TONES`` or ``none``, or ``LONG_OR_EXCESS`` for
       LONG, EXCESS or both), carries none of the flags in ``flags_not``
       (one name or a list), has L equal to ``taps`` (a number, ``cp`` or
       ``lmin``) and has L no larger than ``taps_max``. Each key is checked
       only when given, and the failure lists every link that misses. For
       example, ``"flags_not": "NOISE_ONLY"`` passes links with no flag,
       LONG or EXCESS. In a case with ``known_issue`` the miss goes into
       the script as a comment and into ``misses.txt`` next to it, and
       generation goes on.
   * - ``random_packets``
     - ``count``, ``n_log``, ``jammed``
     - configurations, tone maps and training drawn from the seed, one
       packet each. With ``jammed`` each packet also draws ``GAMMA``,
       ``BETA``, interferers and erasures.
   * - ``random_tones``
     - ``count``, ``n_log``, ``sink``
     - packets of drawn samples, each with its own format and a standard,
       random or gapped map, sometimes with map bits above N. Every
       antenna has uniform samples of its own spread, and a few tones
       are 1.5 to 40 times stronger on some antennas and symbols, some
       of them at (-2048, -2048), with erased samples and tones. The
       model finds for each known tone the largest ``GAMMA`` that raises
       it, and the packet runs at one such limit or one above it, drawn
       evenly over the distinct limits from 1 to 254. The sink speed is
       drawn from ``sink`` before each packet.
   * - ``random_mix``
     - ``count``, ``n_log``, ``idle_limits``
     - ``count`` events drawn from the seed and sent back to back: clean
       packets, aborts of every cause with a random position and tail,
       packets left open, stray beats, single-beat claims, idle gaps,
       applied formats (``IDLE_LIMIT`` drawn from ``idle_limits``, and now
       and then a precursor beyond the prefix) and sink speeds, stopped
       included
   * - ``stray``
     - ``count``, ``tlast``, ``write_with`` (``addr``, ``data``, ``strb``,
       ``offset``)
     - beats without a start of packet. ``write_with`` completes a write
       ``offset`` edges before the first of them.
   * - ``idle_abort``
     - ``cut``, ``write`` (``addr``, ``data``, ``strb``, ``at``) or
       ``read`` (``addr``, ``mask``, ``at``), ``label``
     - the first ``cut`` beats of a packet, left to the ``IDLE_LIMIT``
       abort. With the last beat at edge t the abort is recorded at R = t +
       ``IDLE_LIMIT`` + 1, and the write completes, or the read begins its
       setup phase, at R + ``at``. The write is a CLEAR_COUNTERS or a write
       to ``IRQ_STATUS``. An access that would hold the last beat back for
       ``IDLE_LIMIT`` cycles or more is refused.
   * - ``drain_release``
     - ``offset``, ``max_cycles``
     - with the sink stopped and two packets waiting, starts the sink with
       the oldest packet's TLAST beat held, polls until the bank behind it
       is READY, then releases the TLAST handshake on the edge h of a stray
       beat, with a read of ``STATUS`` that begins ``offset`` edges before h
   * - ``status_trace``, ``status_trace_check``
     - ``bank``, ``phase``, ``max_cycles``
     - ``TRACE`` of the bank of the packet just sent, ``phase`` idle cycles
       after its last beat, and ``TRACECHECK``
   * - ``sweep``
     - ``name``, ``values``, ``steps``
     - runs ``steps`` once per value, with every string ``$name`` in them
       replaced by the value
   * - ``gap_claims``
     - ``count``
     - single-beat packets with tone index 2 and TLAST, each of which
       claims a bank and aborts with TONE_GAP
   * - ``idle``, ``sink``, ``waitout``
     - ``cycles``, ``percent``, ``leave`` and ``max_cycles``
     - the script commands of the same name. ``waitout`` waits for all but
       ``leave`` of the packets still expected.
   * - ``poll_busy``, ``poll_free``
     - ``banks``, ``max_cycles``
     - polls STATUS until the banks are READY or DRAIN, or all FREE
   * - ``poll``
     - ``addr`` (STATUS unless given), ``value``, ``mask``, ``max_cycles``
     - polls a register until the bits in ``mask`` equal ``value``
   * - ``irq``
     - none
     - checks ``o_irq``

Test cases
----------

Every case names its builds and describes itself in its ``description`` key.
The 150 cases in ``dv/tests/cases`` make 278 runs, 125 on the default build,
83 on the ``EXCISION_EN`` = 0 build and 70 on the ``NUM_BANKS`` = 1 build.
With the model self-test, ``tb_xform`` and ``tb_tapdet``, ``make test``
makes 281 runs. The table groups the cases by the part of the interface
specification they exercise.

``tb_tapdet`` replays inverse blocks that ``dv/tests/gen_unit_vectors.py``
writes with the model's decisions, noise results and antenna variances, and
checks every one exactly. Besides random blocks of every kind it sends
directed blocks for every comparison of the decision at every N, both
prefixes and P = 0, odd, not a multiple of 8 and CP. Each comparison gets
blocks one step under its boundary, on it and one step over it, and the
tie and the step over must end in different rules. The three conditions of
the noise test are tried alone and together, the excess test with both of
its sides negative and with either one, and ``Snoise > Sin`` with no hit, a
hit at CP and a hit inside. Pairs of rules that are true at once show the
order (tail and echo, tail and head, echo and noise, noise and head, noise
and excess, head and excess, excess and a hit at CP, no hit and excess).
Blocks at full scale, mantissas of -32768 or 32767 over whole regions,
reach the widest side of every comparison. ``LONG_RATIO`` = 0 turns off
blocks that would trip the head or echo test. Whole-link runs of 24 and 40
equal taps, the 5-tap channel on the standard map at N = 512, the
fixed-power case and noise alone at N = 64 and 512 add the inverse blocks of
every iteration. The generator works each decision out again from the power
of the taps, stops on any difference from the model, and prints the blocks
per rule and per boundary group, with every boundary block that cannot
exist in a configuration and the reason. Seed 1 gives 4,711 blocks and
9,643 checks.

.. list-table::
   :header-rows: 1

   * - Area
     - Cases
     - Rules checked
   * - Sizes and formats
     - ``basic_4x4_n64``, ``size_n128_cp8``, ``size_n256``, ``size_n512``,
       ``antennas_iterations``, ``streams_nsym3``, ``tone_map_edges``,
       ``tone_map_full_and_last``
     - every N, prefix, antenna, stream, symbol and iteration count, the
       Hadamard cover and the Nsym = 3 inverse, maps with no, one or few
       used tones, all 512 tones used and tone 511 alone
   * - Algorithm corners
     - ``noise_only``, ``noise_alone_decision``, ``long_channel``,
       ``long_channel_dense``, ``long_channel_far``,
       ``long_channel_precursor``, ``long_channel_open_precursor``,
       ``weak_channel_decision``, ``short_channel_guard_band``,
       ``corner_precursor_wrap``,
       ``corner_all_saturated``, ``saturation_threshold``,
       ``erased_antenna``, ``interferers``, ``interferers_no_excision``,
       ``excise_every_tone``, ``excision_mix_n512``, ``floor_sweep``,
       ``scale_floor_lmin``, ``register_extremes``, ``ignored_inputs``
     - the tap decision and its flags, LONG with L = CP on every link of a
       4x4 packet whose taps run past the prefix at 10 and 30 dB, LONG or
       EXCESS with L = CP on every link of channels of 2.5 and 4 CP (40
       and 32 equal taps at N = 64, 256 and 320 at N = 512), and of 2 and
       2.5 CP with PRECURSOR = CP/2 and CP, Lmin with
       NOISE_ONLY on every link of noise alone at N = 64 and 512, both
       prefixes and P = 0 and CP, no NOISE_ONLY on any link of the three
       profiles at 0 dB with every tap at its mean power, no flag
       and L of 12 or less on every link of a clean 5-tap channel on the
       standard maps of 512 and 256 tones, LONG with L = CP for an echo at
       tap 40 with PRECURSOR = CP and EXCESS with L = CP for a channel
       that arrives 4 taps early at 64 tones or 8 at 512 with PRECURSOR 0,
       the precursor window, saturation
       only at -2048 and 2047, erasure and excision down to NO_TONES,
       refill and interpolating feeds mixed in the passes at N = 512, the
       excision floor, output scaling, PRECURSOR and LMIN at 128, OUT_SCALE
       31, all-zero input, and map bits, training bits, saturated samples
       and erase flags that must be ignored
   * - Input checks
     - ``abort_tone_gap``, ``abort_tone_dup``, ``abort_early_last``,
       ``abort_missing_last``, ``abort_truncated_sop``,
       ``abort_truncated_idle``, ``idle_limit_exact``,
       ``idle_while_discarding``, ``abort_streams``,
       ``cover_unused_parts``,
       ``tone_index_odd``, ``tone_index_symbol_edge``,
       ``last_cause_sequence``, ``cause_pileup``,
       ``corner_abort_while_draining``, ``abort_symbols_while_draining``,
       ``seq_wrap``, ``idle_abort_edges``, ``abort_tlast_stray``,
       ``idle_abort_meets_start``, ``abort_drop_edges``
     - every cause, its counter, LAST_CAUSE after each one and the ABORT
       bit, a cover check confined to the used rows and columns, two causes on one beat followed by a third on the next,
       discarding up to TLAST, recovery on the next beat, IDLE_LIMIT one
       cycle below and on its value up to 65,535 and never outside a
       packet, reads and clears on the edge of an IDLE_LIMIT abort, odd
       tone indices, a repeated or early tone 0 at a symbol
       boundary, aborts between
       symbols while the other bank drains, the sequence number at every
       claim and its wrap, an aborting beat with TLAST that ends the discard
       so that the next beat is stray, STREAMS and NO_BANK ahead of the tone
       and TLAST checks of their own beat, an IDLE_LIMIT abort on the edge
       of a start of packet, and reads and clears on the edge of a NO_BANK
       drop, a STREAMS abort and a MISSING_LAST abort
   * - Banks and drops
     - ``drop_no_bank``, ``drop_one_bank``, ``release_start``,
       ``truncate_no_free_bank``, ``truncate_one_bank``,
       ``release_claim_one_bank``, ``release_claim_bank_order``,
       ``bank_status``, ``bank_status_one_bank``, ``queued_behind_process``,
       ``drain_under_stall``, ``claim_edges``, ``drain_edges``,
       ``drain_after_ready``, ``abort_free_edges``, ``abort_mid_packet_edges``,
       ``abort_mid_packet_bank1``, ``release_claim_header_only``
     - NO_BANK and the DROP bit, a truncating start of packet that claims
       the bank it frees, a start of packet on the edge of the TLAST
       handshake that frees a bank, the lowest-numbered FREE bank, STATUS
       codes, DRAIN under a stalled sink, STREAMS before the bank check,
       processing in arrival order, SEQ and STATUS read on the edge of a
       claim, DRAIN on the edge after READY and on the edge after the TLAST
       handshake of the packet ahead, FREE, the cause and ABORT on the edge
       after an abort in mid-packet in either bank
   * - Registers and interrupts
     - ``registers_reset_values``, ``registers_pslverr``,
       ``registers_failed_writes``, ``registers_w1c_counters``,
       ``strobes_w1s_w1c``, ``clear_meets_event``,
       ``counters_output_only``, ``header_counts_full``
     - reset values, PSLVERR and that a failed write changes nothing,
       reserved bits, byte strobes, W1S and W1C, the enables and
       ``o_irq``, CLEAR_COUNTERS, a clear on the edge of an event, packet
       counters that count only the packets that leave, and the saturated
       and erased counts at 8,192
   * - Shadowing
     - ``writes_during_packet``, ``corner_tone_map_change``,
       ``apply_during_packet_all``, ``apply_at_start_of_packet``,
       ``apply_while_held``
     - writes and applies during a packet, tone maps changed between
       back-to-back packets at 64, 128 and 512 tones, an APPLY on the edge
       of a start of packet and one or two edges away, a new format applied
       while a finished packet waits for the output
   * - Reset
     - ``reset_alone``, ``reset_mid_traffic``,
       ``reset_mid_traffic_registers``, ``reset_during_apb``,
       ``reset_ingest_tail``, ``reset_inside_packet``,
       ``reset_held_start``, ``reset_held_stray``,
       ``reset_cut_same_header``, ``reset_while_discarding``,
       ``reset_during_apb_read``
     - one- to eight-cycle resets alone and in every bank state, each
       followed in the first cycle by an APB access or a start of packet,
       every register back at its reset value, a reset during an APB
       write, resets on every edge from a packet's last beat to past its
       queue edge and right after a claim, followed by the rest of the
       packet as stray beats, and a reset inside a packet whose remaining
       beats then arrive and must each count as stray. A beat held valid
       through a reset is taken at the second edge after release: a start
       of packet held through resets of one, two and four cycles (with a
       bank held by a stopped sink and a packet cut in ingest, with the
       sink running and the previous packet's TLAST beat lost on the first
       reset edge, and with nothing in the block) starts a packet whose
       header carries the held beat's saturated and erased samples, and a
       held beat of the first symbol, the second symbol and the TLAST beat
       of a packet cut by the reset counts as stray, with no cause and no
       claim. A reset while the tail of an aborted packet is discarded
       makes the beats after it stray. A read whose access phase ends on the
       first reset edge returns its setup-phase value, one met in its setup
       phase returns the reset value, and PRDATA and PSLVERR stay low in
       reset. ``reset_cut_same_header`` matches a required packet whose
       header beat 0 equals that of a packet cut by the reset (see "Seed
       sweep")
   * - Random traffic
     - ``random_back_to_back``, ``random_stalls``, ``random_one_bank``,
       ``random_mix``, ``random_mix_no_excision``, ``random_mix_one_bank``,
       ``input_bubbles``
     - random formats, maps and training, with and without sink stalls,
       random mixes of packets, aborts, drops, stray beats, idle gaps and
       applies on every build, and training beats with gaps of one to seven
       cycles between them
   * - Jammed-tone detector
     - ``detect_worked_example``, ``detect_equal_taps``,
       ``detect_gamma_zero``, ``detect_gamma_shadow``,
       ``detect_erased_jammed``, ``detect_one_antenna``,
       ``detect_flags_empty_antenna``, ``detect_wrap_n512``,
       ``detect_2x2_n128``, ``detect_count_saturated``,
       ``detect_back_to_back``, ``detect_corners``,
       ``detect_legacy_cfg2``, ``detect_registers``,
       ``detect_no_excision``, ``detect_formats``, ``detect_random``,
       ``detect_random_builds``, ``detect_random_no_excision``,
       ``detect_reset_during_scan``, ``detect_limits_symbols``,
       ``detect_window_gaps``, ``detect_power_rails``,
       ``detect_last_antenna``, ``detect_scan_overlap``,
       ``detect_random_decisions``, ``detect_weak_antenna`` and the
       ``_one_bank`` versions of the last seven
     - the detector rule, shared flags, header counts and their
       saturation, K = 0 from flags, a nearly silent antenna that raises
       a tone for every antenna, ``GAMMA`` shadowing, ``CFG3`` and
       ``VERSION``, the ``EXCISION_EN`` = 0 build (see "Jammed-tone
       detector" below)
   * - Latency
     - ``latency_n64``, ``latency_n512``, ``latency_excision``,
       ``latency_worst_n64``, ``latency_worst_n512``,
       ``latency_worst_no_excision``, ``latency_worst_detect_n64``,
       ``latency_worst_detect_n512``
     - the latency figures of the requirements, with the detector off and
       on
   * - Noise credit
     - ``noise_wait_4x4``, ``noise_credit_n64``, ``noise_credit_stalls``,
       ``noise_credit_stalls_one_bank``, ``noise_credit_engine_idle``
     - at most 9 inverse blocks waiting for their noise result, at the
       highest block rate of a 4x4 packet, the credit holding jobs back
       in 12 packets in a row, and holds against an idle engine input with
       the latency limit (see "Unit contracts")

``weak_channel_decision`` and ``long_channel_open_precursor`` run on the
default build, and each has a ``_no_excision`` version with the same seed
for the ``EXCISION_EN`` = 0 build, because excision changes their outputs.
``weak_channel_decision`` sends one packet of each profile at 0 dB with
every tap at its mean power, at N = 64 and 512 on the standard maps with P
= 0 and CP, and requires that no link is NOISE_ONLY.
``long_channel_open_precursor`` sends channels of 2 CP and 2.5 CP equal
taps at 10 and 30 dB with PRECURSOR = CP/2 and CP, at N = 64 on the
standard map and at N = 512 on tones 6 to 250, and requires LONG or EXCESS
with L = CP on every link.

A link leaves rule 3 only when Sfirst exceeds Slast + 2 Sfar, and three
cases have a link on the wrong side of that test. With seed 193 the model
flags two links of the 12-tap packets NOISE_ONLY with L = 1, on both builds.
For link 6 at N = 64 with P = CP, Sfirst - Slast is 1.02 times 2 Sfar in
the first iteration and 0.99 and 0.94 times it in the second and third, so
the link falls to rule 3 after the first. Link 12 at N = 512 with P = CP is
flagged in every iteration, at 0.81 times 2 Sfar in the first and 0.42 to
0.45 times in the last. With seed 192 ``noise_alone_decision`` ends link 5
of its first packet (N = 64, CP = 16, P = 0) with L = 6 and no flag. Noise
alone gives it Sfirst - Slast of 1.13 times 2 Sfar in the third iteration,
so rule 3 does not apply and the scan decides. The three cases are known
issues. They still run on the RTL, and a run ends as KNOWN only when every
check passes.

``clear_meets_event`` puts a clear on every edge around an event, with
every bit checked. With a stray beat accepted at edge t, a CLEAR_COUNTERS or
STRAY clear runs from t - 2 to t + 7. With a start of packet at edge t that
truncates an open packet and fails on its tone index, TRUNCATED is recorded
at t + 1 and TONE_GAP at t + 2, and a CLEAR_COUNTERS or ABORT clear runs from
t - 1 to t + 4. A clear at t + 1 therefore leaves ``CNT_TRUNCATED`` at zero
and ``CNT_TONE_GAP`` at one, and an ABORT clear at t + 2 leaves the bit set.
With an output TLAST handshake held to edge t, a CLEAR_COUNTERS or DONE
clear runs from t - 2 to t + 2, so a clear at t leaves ``CNT_PACKETS`` at
zero and DONE set.

Four cases read on the edges of the events that ``clear_meets_event`` does
not reach. In ``idle_abort_edges`` the IDLE_LIMIT abort is recorded at
edge R = t + ``IDLE_LIMIT`` + 1 for limits of 1, 3 and 9. Reads of ``CNT_TRUNCATED``,
``LAST_CAUSE`` and ``IRQ_STATUS`` that begin their setup phase from R - 2 to
R + 2 must see the abort from R on. CLEAR_COUNTERS and ABORT clears complete
from R - 2 to R + 2, so a clear at R leaves the counter at zero and the bit
set. At a limit of 1 the clears start at R - 1, because a write that
completes on the last beat's edge holds that beat back one cycle, which is
itself an idle cycle that ends the packet. In ``claim_edges`` reads of
``SEQ`` and ``STATUS`` begin from t - 2 to t + 2 around a start of packet at
edge t and must show the claim from t + 1 on, and a CLEAR_COUNTERS on the
same edges must leave ``SEQ`` alone. A claim has no status bit and ``SEQ``
and ``STATUS`` are read-only, so there is no clear that meets it. In
``abort_free_edges`` a start of packet at edge t that claims bank 0 and fails
on its own beat must read INGEST at t + 1 and FREE from t + 2, and an
``IDLE_LIMIT`` abort recorded at R must read FREE from R on. In
``drain_edges`` the TLAST handshake of the packet in bank 0 is released at
edge h while bank 1 is READY, and reads from h - 3 to h + 3 must show bank
0 FREE from h on and bank 1 DRAIN from h + 1 on. ``drain_after_ready``
traces a bank with nothing ahead of it, with the sink ready and stopped, at
1x1 and 2x2. None of the four counts processing cycles, so they hold for
any processing time.

``abort_mid_packet_edges`` reads on the edges of an abort in mid-packet. A
packet in bank 0 aborts with TONE_DUP on beat 21 or with EARLY_LAST on beat
40, accepted at edge t. Reads of ``STATUS``, ``LAST_CAUSE``, ``IRQ_STATUS``
and the cause's counter begin their setup phase from t - 3 to t + 3, and
must show INGEST and the old values up to t and FREE, the cause, ABORT and
the count from t + 1 on. CLEAR_COUNTERS and ABORT clears complete on the
same edges, so a clear at t + 1 leaves the counter at zero and the bit set.
``abort_mid_packet_bank1`` reads the bank 1 field
of ``STATUS`` on the same edges while bank 0 holds a finished packet for a
stopped sink.

Statements without a test
~~~~~~~~~~~~~~~~~~~~~~~~~

We went through the interface specification rule by rule against the case
files, the testbench checks and the assertions, from "Ports" to "Timing"
apart from "Algorithm". The rules of "Algorithm" were not traced one by one
to cases, and they are checked only as far as every case compares its output
with the model bit for bit. These statements are checked by no case.

* Counters saturate at 2^32 - 1. That takes 2^32 events at the ports, and
  the testbench has no way to preload a counter. The ``tce_csr_counters``
  proof covers it.
* TLAST is low during reset. ``a_out_last_reset`` checks it after every
  reset edge of every case, but no case resets the block while the output
  presents its TLAST beat, because no command stops the sink on a chosen
  beat and keeps it stopped through a reset.
* An output handshake on the first reset edge ("Reset" of the interface
  specification). The generator refuses a reset while a packet may be
  leaving, so no case makes one.
* A beat held valid through a reset that also meets an APB access. The
  testbench fails a case with any command between ``RESETHOLD`` and its
  beats, and the generator refuses a reset step with ``source`` and a
  ``write`` or a ``read``.
* A clear that completes two edges before an ``IDLE_LIMIT`` abort at a limit
  of 1. That edge accepts the packet's last beat, and a write tied to it
  holds the beat back one cycle, which ends the packet early.

Seed sweep
~~~~~~~~~~

When the noise credit went into ``tce_seq``, we ran the top-level
testbench on 1,848 cases drawn from seeds that ``make test`` does not use,
two at a time. Each case was written as a case file outside
``dv/tests/cases``, generated by ``tcemodel.gen`` and run on the testbench
builds of ``make test`` with the same plusargs, random initial state
included, and each run was judged by the rules of ``scripts/run_tests.py``.
The script that drew and ran the cases is not in the repository. All 1,848
runs passed, with 3,648,772 checks in all.

.. list-table::
   :header-rows: 1

   * - Cases
     - Builds
     - Runs
     - Most cycles held in a run
     - Most blocks waiting in tapdet
   * - the steps of the three random-mix cases, seeds 1000 to 1279
     - all three
     - 840
     - 44
     - 4
   * - the same with 120 events at N = 64 alone, seeds 1 to 40
     - all three
     - 120
     - 32
     - 4
   * - 4x4 formats at N = 64, seeds 1 to 170
     - all three
     - 510
     - 132
     - 4
   * - 4x4 formats at N = 128, seeds 1 to 25
     - all three
     - 75
     - 0
     - 2
   * - 4x4 formats at N = 64 or 128, seeds 200 to 210
     - all three
     - 33
     - 89
     - 4
   * - resets 1 to 1,100 cycles after a 4x4 packet with four iterations,
       seeds 1 to 60
     - all three
     - 180
     - 12
     - 4
   * - one 4x4 format with three packets, N = 64 (seeds 1 to 30) and
       N = 128 (seeds 1 to 15)
     - default and ``EXCISION_EN`` = 0
     - 90
     - 21
     - 4

Every 4x4 format has four symbols and draws one to four iterations, both
prefixes, the standard or a random map, and ``BETA`` and ``GAMMA`` each at 0
or at the reset value, and now and then a ``PRECURSOR`` of up to 3 and an
``LMIN`` of up to 4. A case sends two to four formats, each with two to six
packets back to back, some of them noise only or with an interferer on one
to four tones, while the sink is ready 10 to 100 percent of the time. A
format with three iterations at N = 64 first sends one packet with a latency
check, after every earlier packet has left. The reset cases stop the sink,
send a packet and reset the block 1 to 1,100 cycles after its last beat, at
N = 64 or 128, and then send one to three packets at N = 64.

The credit held inverse jobs back in 800 runs, for 30,388 cycles in all, and
tapdet never had more than 4 blocks waiting. In the runs with one format at
N = 64, three packets held jobs back for 21 cycles with one iteration and 12
cycles with two to four iterations and no excision pass (``BETA`` at 0 or
the ``EXCISION_EN`` = 0 build). With ``BETA`` at its reset value in the
default build they held none. The sink, map, prefix, channel and ``GAMMA`` made
no difference. At N = 128 the credit held no job in any run, so no case for
it was added at that size. ``noise_credit_n64`` sends 12 packets, most of
them with one iteration, and the credit holds jobs back in 75 cycles.

The 375 latency checks at 4x4, N = 64, four symbols and three iterations
took at most 1,149 cycles against the 1,280 of the requirements (seed 200 of
the mixed sizes, default build, ``BETA`` and ``GAMMA`` at reset, 8 taps at
6.4 dB). These packets carry no interferer, so the worst cases of
``latency_worst_n64`` remain the figure of record.

Because a reset brings ``SEQ`` back to zero, the packet after a reset can
have the same header beat 0 as an optional packet that the reset cut.
``reset_cut_same_header`` sends such a pair, one 1x1 packet at N = 64 each,
and checks that the second is matched as the required packet it is. This is
why the scoreboard drops lost packets at the reset rather than by looking at
the first beat that arrives after it. The reset cases in the table put three
single-beat claims after each reset, which move ``SEQ`` on.

Jammed-tone detector
~~~~~~~~~~~~~~~~~~~~

The model's detector is checked against the interface specification before
any case uses it. The self-test works both examples of "Jammed-tone
detector" in the interface specification through ``fixed.detect`` and the
packet model: Nsamp, Psum, Nkept, Pkept, the neighbour sums of the tones
the text names, the raised and flagged tones and the header counts (3 on
all four antennas in the first, none in the second). It also runs the rule
written out again tone by tone in plain integers, apart from
``fixed.detect``, on 120 random inputs (N = 64, 128 and 512, one to four
antennas and symbols, random maps and erasures, ``GAMMA`` from 0 to 255,
strong tones on some antennas) and requires the same flags and figures
from both.

Every detector case compares the output with the model bit for bit, so the
flags reach the check through K, the interpolated tones and the header
counts. Most packets also carry ``expect_flagged``, so a case whose
stimulus stops giving the flags it was written for fails at generation.

.. list-table::
   :header-rows: 1

   * - Case
     - What it drives
   * - ``detect_worked_example``
     - the first example of the specification at 4x4 (header count 3 on
       every antenna, GAMMA at reset), then a Rayleigh packet jammed on
       antenna 2 alone, with ``CNT_ERASED`` and ``CNT_EXCISED`` at zero
   * - ``detect_equal_taps``
     - eight equal taps at N = 64, one stream without noise and at 30 dB,
       and two streams, no tone flagged, and sixteen equal taps, four flagged
   * - ``detect_gamma_zero``
     - ``GAMMA`` = 0 on jammed packets at N = 64 and 512 (counts zero,
       excision as before), and ``BETA`` = 0 with ``GAMMA`` = 12
   * - ``detect_gamma_shadow``
     - a ``CFG3`` write without APPLY, APPLY on the start-of-packet edge
       and one edge after it, a ``CFG3`` write one edge before it, and a
       write and APPLY during a packet
   * - ``detect_erased_jammed``
     - jammed tones erased in one symbol on one antenna (not flagged
       there), and a jammed tone erased on three of four antennas
   * - ``detect_one_antenna``
     - 1x1 with jammers at every N and one to four symbols
   * - ``detect_flags_empty_antenna``
     - an antenna whose only known tones are raised by another antenna, so
       its links end with NO_TONES, with fixed samples and with Rayleigh
       channels
   * - ``detect_wrap_n512``
     - jammers at tones 1, 2, 510 and 511, and at 0, 3, 508 and 511 with
       every tone used, so that the neighbours wrap at N
   * - ``detect_2x2_n128``
     - 2x2 at N = 128 with two symbols and both prefixes, one jammer on
       antenna 1 alone
   * - ``detect_count_saturated``
     - 384, 256 and 255 flagged tones per antenna (header 255) and 102
   * - ``detect_back_to_back``
     - a jammed first packet after reset from random flop state, three
       back-to-back packets jammed on tones 5 to 8, a clean packet after
       one that flagged tone 63, jammed and clean packets under sink
       stalls, and ``GAMMA`` changed between packets
   * - ``detect_formats``
     - one to four symbols and streams (Nsym = 3 with the cover inverse),
       one to four antennas, every N, both prefixes, a random map, strong
       samples on antennas at or above Nrx, and interferers Rayleigh-faded
       per antenna (``faded`` in the packet step)
   * - ``detect_random``
     - 46 back-to-back packets with random formats, ``GAMMA`` and ``BETA``,
       up to three interferers of one to four tones at 5 to 35 dB on random
       antennas, sometimes faded, and erasures, under sink stalls
       (``jammed`` in the ``random_packets`` step)
   * - ``detect_random_builds``, ``detect_random_no_excision``
     - 20 random jammed packets each on the ``NUM_BANKS`` = 1 build, under
       sink stalls, and on the ``EXCISION_EN`` = 0 build, which flags and
       excises nothing
   * - ``detect_reset_during_scan``
     - a reset 2 to 80 cycles after a jammed packet's TLAST at N = 64 and
       200 cycles after it at N = 512, while the detector scans, then a
       jammed and a clean packet
   * - ``detect_corners``
     - a nearly silent and an all-zero antenna (Pkept = 0), Nkept = 0, one
       used tone (Nnear = 0), every sample at the rails, ``GAMMA`` 1 and
       255, and with one symbol the exact limits: a tone on the censoring
       limit and one above it (which decides a jammer's flag at ``GAMMA``
       172), a tone equal to the censored mean and one above it, neighbour
       sums equal to the tone, every tone equal
   * - ``detect_legacy_cfg2``
     - ``CFG2`` written with bits 31:24 at zero and at ones, ``CFG3``
       never written: the detector stays on
   * - ``detect_registers``
     - ``VERSION``, the ``CFG3`` reset value, all 256 ``GAMMA`` values
       written and read back with no PSLVERR, reserved bits, strobes,
       APPLY and reset, 0x02C unmapped, on every build
   * - ``detect_no_excision``
     - the ``EXCISION_EN`` = 0 build with ``GAMMA`` 12, 1 and 255 on
       jammed packets: no flag, counts zero, ``CFG3`` read back
   * - ``detect_limits_symbols``
     - a tone on the censoring limit and one unit of power above it at
       Nsym 2, 3 and 4 and with an odd Nsamp, which decides its flag at
       ``GAMMA`` 4, and tones equal to ``GAMMA`` times the censored mean
       (255) and times the neighbour mean (100), and one unit above each
   * - ``detect_window_gaps``
     - one used neighbour 3 to 8 tones above or below a strong tone, a
       censored neighbour beside a kept one, single neighbours across the
       wrap at N = 128 and 256, and neighbours erased in one symbol and
       in all
   * - ``detect_power_rails``
     - jammers at the rails on I alone, Q alone and both, Ptone = 2^25
       and Pnear = 2^28 in a railed block, and at N = 512 Psum = 2^34 and
       ``GAMMA`` times Pkept above 2^41
   * - ``detect_last_antenna``
     - every N and prefix with one to four antennas and symbols, jammers
       near DC and the band edges on the last antenna alone, strong tones
       on the first antenna at or above Nrx, one jammer per antenna, and
       an erased strong tone raised nowhere
   * - ``detect_scan_overlap``
     - a new format, map and ``GAMMA`` applied during a packet's scans
       and a packet ingested before they end, aborts of every cause and a
       claim of the freed bank during the scans, and resets during short
       scans and during scans with a packet in ingest
   * - ``detect_random_decisions``
     - 60 packets of the ``random_tones`` step, each with ``GAMMA`` on
       one tone's flag decision, under sink stalls
   * - ``detect_weak_antenna``, ``detect_weak_antenna_one_bank``
     - an antenna of noise at 0.25 LSB rms in 4x4 packets with four
       symbols, three iterations and ``GAMMA`` at reset, on the default
       and ``NUM_BANKS`` = 1 builds with the same seed. The weak antenna 3
       raises tone 41 at N = 64 and the weak antenna 1 raises tone 123 at
       N = 512, and every antenna loses that tone (``expect_raised``,
       ``expect_flagged`` and the mark ``shared``). A weak antenna 0 at
       N = 64 and a weak antenna 3 at N = 512 raise nothing. The two
       packets that raise a tone run alone and check the latency, 1,153
       and 7,230 cycles (``make test``)
   * - ``detect_limits_symbols_one_bank``,
       ``detect_window_gaps_one_bank``, ``detect_power_rails_one_bank``,
       ``detect_last_antenna_one_bank``,
       ``detect_random_decisions_one_bank``
     - the steps of the case without the suffix, with a seed of its own, on
       the ``NUM_BANKS`` = 1 build, where each packet waits for the one
       before it to leave
   * - ``detect_scan_overlap_one_bank``
     - the scans, applies and resets of ``detect_scan_overlap`` on the
       ``NUM_BANKS`` = 1 build. A packet that starts during the scans finds
       the only bank held and is dropped with NO_BANK. The dropped packets
       carry a tone gap, an early TLAST, a duplicate tone or a cut and
       count NO_BANK alone, and the next packet claims the bank after the
       drain or on the edge of the TLAST handshake that frees it

A case runs on several builds only when the generator gives the same script
for each. With one bank the generator waits for each packet to leave before
the next starts, so most detector cases need a ``_one_bank`` version of
their own. ``detect_worked_example``, ``detect_flags_empty_antenna``,
``detect_legacy_cfg2``, ``detect_wrap_n512``, ``detect_registers`` and the
two ``latency_worst_detect`` cases give the same script on both builds and
run on both. ``detect_random_builds`` runs on one bank alone, and every
other detector case from before ``detect_limits_symbols`` runs on the
default build alone. The ``EXCISION_EN`` = 0 build has no detector, and
``detect_no_excision``, ``detect_random_no_excision`` and
``detect_registers`` run there.

``latency_worst_detect_n64`` and ``latency_worst_detect_n512`` run with
``GAMMA`` at 12. At N = 64 the weak packets carry interferers at 8 and 2 dB,
which the detector leaves and which make every link excise in both passes,
and the generator checks both. At N = 512 a short search of levels on the
model, made outside any make target and not kept in the repository, found no
interferer that the detector leaves and that every link excises in both
passes. An excision pass needs a residual above ``BETA`` (6.0) times the
link's signal level, and at that size the detector already flags most tones
that strong. The weak packets there (8 and 5 dB) are flagged nowhere and
excised on some links. Both cases also replay the jam
and mixed packets of ``latency_worst_n64`` and ``latency_worst_n512``, whose
30 dB tones the detector now flags, a noise-only packet, and the same fixed
samples at ``GAMMA`` 12 and 0, which flag and excise nothing, so their
difference is the cost of the scans.

.. list-table:: Latency with the detector, ``make test``
   :header-rows: 1

   * - Packet
     - N = 64 (limit 1,280)
     - N = 512 (limit 9,000)
   * - Scan cost, fixed samples at ``GAMMA`` 12 less ``GAMMA`` 0
     - 1,129 - 1,043 = 86
     - 7,343 - 6,809 = 534
   * - Weak interferers
     - 1,196 (every link excises in both passes)
     - 7,354 to 7,432
   * - Jam packets of the worst case without the detector
     - 1,158 and 1,180
     - 7,293 and 7,495
   * - Mixed packets of the same
     - 1,129 and 1,169
     - 7,411
   * - Noise only
     - 1,129 and 1,141
     - 7,307 and 7,296
   * - Largest
     - 1,196, 84 cycles of margin
     - 7,495, 1,505 cycles of margin

Adding the scan cost to the worst case without the detector (1,149 and 6,949
cycles) gives 1,235 and 7,483, but that sum is not a bound. At N =
512 the jam packet at CP = N/8 takes 7,495 cycles, 12 more, because the
flags change which tones the excision passes find, and the worst patterns
without the detector came from a random search, not from a proof. Both
figures are the largest found and stay well within their limits, with the
least room (84 cycles) at N = 64.

Reads after ``WAITOUT`` start their setup phase at the edge of the last TLAST
handshake or later, because the scoreboard counts the packet at that edge.
The interface specification records the packet counters, DONE and LOW_CONF
at that same edge, so these reads see them without a wait.

Limits of the detector
~~~~~~~~~~~~~~~~~~~~~~

Two limits of the detector rule are measured on the model
(``make model``).

A clean channel of equal taps gathers its power in a main lobe, and when the
lobe is wider than the neighbour test allows, 2 to 8 of its tones are
flagged. This starts at 12 taps at N = 64 and at 32 taps at N = 512. The
equal-tap table of ``make model MODEL_ARGS=--detector`` gives the NMSE.

.. list-table::
   :header-rows: 1

   * - Channel
     - NMSE at ``GAMMA`` = 0
     - NMSE at the reset ``GAMMA``
   * - 12 equal taps, N = 64
     - -33.6 dB
     - -0.1 dB
   * - 64 equal taps, N = 512
     - -40.2 dB
     - -1.2 dB

32 equal taps at N = 512 lose 3 dB. ``detect_equal_taps`` checks the flags
of such a channel on the RTL. The exponential profiles gave no flag with
four symbols (``make accept``). ``GAMMA`` = 0 avoids the loss.

An antenna that carries almost nothing raises tones, and the shared flags
remove those tones from the other antennas (Design review, E5). ``make
model MODEL_ARGS="--weak-antenna --channels 2000"`` gives the rates with
four symbols.

.. list-table::
   :header-rows: 1

   * - Noise in I and in Q
     - Antennas that raise a tone, N = 64
     - Same, N = 512
   * - 0.25 LSB rms
     - 5.3%
     - 13.4%
   * - 0.24 LSB rms
     - 6.1%
     - 27.4%

On the packets that lose a tone, the other antennas' links lose 0.2 dB at N
= 64 and 0.02 dB at N = 512, in double precision. On the RTL,
``detect_weak_antenna`` and its one-bank version run such an antenna
raising a tone at N = 64 and 512 (see "Jammed-tone detector" above).

Running
-------

Every command runs from the repository root.

.. code-block:: sh

   PYTHONPATH=dv/model python3 -m tcemodel.selftest
   PYTHONPATH=dv/model python3 -m tcemodel.gen --case dv/tests/cases/basic_4x4_n64.json --out build/cases/basic_4x4_n64
   PYTHONPATH=dv/model python3 -m tcemodel.nmse
   PYTHONPATH=dv/model python3 -m tcemodel.nmse --channels 200 --n512
   PYTHONPATH=dv/model python3 -m tcemodel.nmse --detector
   PYTHONPATH=dv/model python3 -m tcemodel.nmse --weak-antenna --channels 2000

The self-test, which ``make test`` also runs, compares the transform with
``numpy.fft`` for every N, both directions and several halving counts. It
requires an error of at most 16 output LSB at the peak and 2 LSB rms. The
peak limit allows for the small bias of rounding halves up in the halving
stages. It also checks the despreading coefficients
of every cover, symbol count and stream count against the pseudo-inverse
property. The accuracy tables use one link with one symbol, the standard tone
map, three iterations and the reset values of BETA and LONG_RATIO.

``make model`` runs ``tcemodel.nmse`` with ``MODEL_ARGS``. With ``--detector``
it prints only the jammed-tone detector's tables, and with ``--weak-antenna``
only the tables of an antenna that carries almost nothing and of antennas
with noise alone, with ``--channels`` packets per point.

``make test`` runs ``scripts/run_tests.py``, which builds the testbenches,
generates the vectors of every case and runs each case on each of its
builds. Every run ends with one of three results.

.. list-table::
   :header-rows: 1

   * - Result
     - When
   * - PASS
     - The testbench made at least one check, every check passed and every
       latency figure is within its limit. In a case with ``known_issue``
       whose expectation held, the detail says that the known issue did not
       show, so its entry can be removed.
   * - KNOWN
     - The run passed as above, but the model missed the case's own
       ``expect_links`` and the case names a ``known_issue``. The detail
       gives the first miss and the known issue.
   * - FAIL
     - Anything else, such as a failed check, the watchdog, an assertion, a
       crash, a wall-clock time-out, a build or generation error, or a miss
       in a case without ``known_issue``.

A known issue excuses only the model's expectation, so a case with one is
still compared with the model beat for beat and a failed run is a FAIL.
The closing line counts KNOWN runs as passed, only a FAIL makes ``make
test`` fail, and ``test/summary.json`` in the build folder lists every run
with its result and detail.

Acceptance runs
---------------

The accuracy, tap-count and interference figures of the requirements are
measured on the RTL by ``make accept`` (``python3 -m tcemodel.accept``). It
stays out of CI because the full run takes about eight minutes on two cores.
It builds the top-level testbench of the default build, writes a case for
every point and runs it with ``+dump``, so each figure comes from the beats
the block actually sent. The expected packets are still compared beat for
beat, so each run also checks bit-exactness against the model.

A point is one run of 13 packets at 4x4 with four training symbols and three
iterations. Every link of a packet is a channel of its own (link l = 4r + s),
so a point holds 208 channels. The packets use the standard tone map, training
drawn per point, CP = N/4, P = 0, Lmin = 1, S = 0, the reset values of
``BETA`` (6.0), ``LONG_RATIO`` (24) and ``COVER``, a backoff of 8 and a sink
that is always ready. For each point we sum the squared error of every link on
the used tones against the true channel and divide it by the summed channel
power. With S = 0 the output is in input units, so it is compared with the
true response directly. The double-precision NMSE comes from the model's
double mode on the same received samples, and the tap count in the header
link record is compared with that mode's L.

.. list-table::
   :header-rows: 1

   * - Figure
     - Points
     - Measure
     - Limit
   * - Accuracy
     - 0 to 30 dB in 5 dB steps, 5-, 8- and 12-tap profiles, N = 64 and 512
     - RTL NMSE less double-precision NMSE
     - 0.5 dB either way at every point
   * - Tap count
     - the accuracy points at 10 dB and above
     - links whose L equals the double-precision L
     - at least 95% of all those links
   * - Interference
     - 8-tap profile, the same SNR points and sizes, interferer on 1, 2, 3
       and 4 tones
     - RTL NMSE with the interferer less RTL NMSE without it
     - 1 dB at every point

The interferer is 20 dB above the signal power per receive tone on every
antenna, on used tones drawn per packet, with a random phase on each symbol
and antenna. This fixed level is the figure of record. With ``--faded`` the
level is Rayleigh-faded per antenna instead, with the same mean. At a
backoff of 8 it is clipped at the input rails. A jammed run replays the
channels, noise and training of the accuracy run at the same point, so the
difference shows the effect of the interferer alone.

Each tap-count miss is printed with its profile, size, SNR, channel and both
counts. For the runs without an interferer, the command prints the mean and
largest number of tones excised per link at each size and SNR, taken from
the header link records, to show how often noise alone trips the excision
threshold. It also prints the register words of every run and fails if the
runs did not all use the same words apart from ``N_LOG``. A missed figure is
reported with its worst point and fails the command, and so does a run whose
packets differ from the model. The command also fails when a run cannot
complete, which covers a failed build, a wall-clock time-out, the testbench
watchdog and a dump that is missing, cut short or malformed.

.. list-table::
   :header-rows: 1

   * - Option
     - Default
     - Effect
   * - ``--channels``
     - 200
     - channels per point, rounded up to whole packets of 16 links
   * - ``--quick``
     - off
     - 20 channels per point, rounded up to two packets (32 channels), a
       smoke run of about three minutes on two cores
   * - ``--jobs``
     - 2
     - runs in parallel
   * - ``--seed``
     - 2026
     - stimulus seed
   * - ``--interference-snrs``
     - ``all``
     - SNR points of the interference run, separated by commas
   * - ``--sim``
     - none
     - an existing testbench binary, used instead of a new build
   * - ``--model``
     - off
     - takes the bit-accurate model's packets in place of the RTL's, with no
       build, so the figures are the model's alone
   * - ``--gamma``
     - reset
     - ``GAMMA`` of every run, written to ``CFG3``
   * - ``--faded``
     - off
     - gives each interferer tone a Rayleigh gain per antenna, fixed over the
       symbols, with the same mean power
   * - ``--interference-only``
     - off
     - runs the interference points and their clean runs alone
   * - ``--edge``
     - off
     - runs an interferer on the last four used tones below N/2 (tones 23
       to 26 at N = 64), the same tones erased with no interferer, and their
       clean runs, at the interference SNR points and in place of the
       acceptance points, so no acceptance figure is measured
   * - ``--timeout``
     - 1200
     - wall-clock limit of one run in seconds

Results
~~~~~~~

These figures were measured by ``make accept`` with the defaults above (98
runs, 208 channels per point, 5 min 1 s at ``-j 2``).

.. list-table::
   :header-rows: 1

   * - Figure
     - Limit
     - Result
     - Worst point
   * - Accuracy
     - 0.5 dB
     - met at all 42 points
     - +0.29 dB at N = 64, 5 taps, 30 dB
   * - Tap count
     - 95%
     - met, 6,213 of 6,240 links agree (99.6%)
     - 98.1% at N = 512, 8 taps, 15 dB
   * - Interference
     - 1 dB
     - met at all 56 points
     - +0.77 dB at N = 64, 8 taps, 5 dB, four interferer tones
   * - Bit-exactness
     - every beat
     - every packet of the 98 runs matches the model
     -

Every interferer tone was flagged by the detector and no other tone. On the
clean runs the mean number of tones excised per link is at most 0.07 at N =
64, and 0.73 to 0.87 at N = 512 from 0 to 10 dB, falling to 0.03 at 25 dB and
0.002 at 30 dB.

Two earlier ``make accept`` runs with excision alone, on the RTL of their
time, show what the detector fixed. With exactly three iterations, as now,
the interference figure was missed at 28 of 56 points, worst +16.93 dB at N
= 64, 25 dB and four tones (Design review, M1). Before that, while a link
still ran extra iterations after an excising pass (Design review, Q1), it was
missed at 2 of 56 points: +1.12 dB at N = 64, 0 dB and four tones, where the
double-precision model degrades by the same amount, and +1.02 dB at N = 512,
10 dB and four tones. Four interferer tones inflate sigma2 in the first
iteration, which is the limit on ``BETA`` that the design review describes
(R3).

The ``--faded`` run has not been made on the RTL with the detector.

The interference figure is met on the mean over 208 channels per point.
With fewer channels a point that draws an interferer tone at the band edge
goes above 1 dB. ``make accept ACCEPT_ARGS="--model --quick"`` (20 channels
per point, rounded up to two packets or 32 channels) misses the figure at 3
of 56 points, worst +1.30 dB at N = 64, 8 taps, 30 dB and four tones, and
that run therefore fails.

Band-edge interferers
~~~~~~~~~~~~~~~~~~~~~

An interferer at the edge of the used band costs more than 1 dB even when
the detector flags every jammed tone, because a flagged edge tone is
estimated from known tones on one side only. ``make accept
ACCEPT_ARGS=--edge`` measured it on the RTL at 4x4 with 208 channels per
point, bit-exact against the model, and ``--model --edge`` gives the same
figures on the model alone.

.. list-table::
   :header-rows: 1

   * - Size
     - Interferer tones
     - Cost at 30 dB
     - Above 1 dB
   * - N = 64
     - 23 to 26
     - +6.93 dB
     - from 15 dB up
   * - N = 512
     - 205 to 208
     - +1.46 dB
     - from 25 dB up

Erasing the same tones with no interferer costs the same to within 0.05 dB,
so the loss is that of estimating the edge tones and not of the detector.
The acceptance runs draw the interferer tones at random, and no acceptance
point places them at the edge (Design review, E3).

Coverage
--------

``make coverage`` measures how much of the RTL the tests reach. ``make test``
builds the three top-level testbench builds and the unit testbenches with
Verilator line and user coverage, and each run writes its own coverage file
to ``build/cover/dat``. ``make coverage-report`` merges the files of the last
test run with ``verilator_coverage`` and takes the figures from ``rtl/``
alone, so testbench code never counts. ``make coverage`` runs both, and CI
runs the report after its own test run, so no test runs twice.

We report two figures per module. A line is a source line that holds a
Verilator coverage point, and it counts as reached when any block or branch
point on it was reached (the lines come from the lcov export of
``verilator_coverage``). A branch is one arm of an ``if`` or of a ``?:``.
Verilator counts ``case`` items and ``else if`` arms as line points, so they
show in the line figure. It puts no point on a continuous assignment, so
lines written as ``assign`` fall outside both figures.

Only runs that end as PASS count. A failing run ends at ``$fatal`` before
Verilator writes its file, and a KNOWN run writes its file but is listed as
not counted. The target fails when lines or branches are below 90% after the
exclusions, when a cover point is not hit, when a test run fails, when a
passing run left no coverage file, or when an exclusion no longer matches its
source line or any point.

.. code-block:: sh

   make coverage

From an empty build folder it takes about four minutes on two cores of a
loaded machine, nearly all of it in the five Verilator builds. The report
lands in ``build/cover/report``: the merged data, the annotated sources and
``missed.txt``, the list of points that were not reached.

Exclusions
~~~~~~~~~~

Each exclusion is one line of ``dv/coverage_waivers.txt`` with its reason. A
line range also gives the text of its first line, and the check fails if the
source has moved.

.. list-table::
   :header-rows: 1

   * - Code
     - Reason
   * - Code compiled only when ``SYNTHESIS`` is not defined
     - The RAM macro models and the assertion blocks are not in the netlist.
   * - The case items of ``weigh()`` in ``tce_ingest_ls``, the clamps of
       ``sat_value()`` in ``tce_refill_front`` and the right-shift arm of
       ``renormalize()`` in ``tce_xform_reorder``
     - Verilator 5.052 never counts a branch whose body ends in ``return``,
       so a taken branch reads zero. On a copy of the RTL with these returns
       written as assignments, run outside ``make coverage``, the
       default build's cases and ``tb_xform`` reached every one of these
       branches.
   * - ``recip_entry()`` and ``recip_table()`` in ``tce_refill_interp``
     - Constant functions run at elaboration and never in simulation.

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements in
``dv/tb/tce_tb_cover.sv``, bound into ``tce_top`` in the coverage builds
only. They watch the ports, the bank states and the abort causes. The
detector's points are in the scoreboard (``dv/tb/tce_tb_scoreboard.sv``),
because the events that the ports do not show come from the model's marks
on the expected packets.

.. list-table::
   :header-rows: 1

   * - Group
     - Points
   * - Input errors
     - every abort cause, TRUNCATED by a start of packet and by
       ``IDLE_LIMIT``, NO_BANK, a stray beat
   * - Packet flow
     - an abort while a bank drains, a start of packet right after an
       abort, back-to-back packets, a start of packet at the TLAST handshake
       that frees a bank, the same with no other bank FREE, a truncating
       start of packet with no bank FREE, both banks held by the output, a
       QUEUED bank, an output stall, a gap between input beats
   * - Output packets
     - each N, both CP lengths, each Nrx, Nss, Nsym and Niter, a non-zero
       ``PRECURSOR``, ``LMIN`` above 1, saturated and erased samples, a map
       with no used tone
   * - Link records
     - NOISE_ONLY, LONG, EXCESS, NO_TONES and an excised tone
   * - Registers
     - PSLVERR on a read and on a write, a write and an apply during a
       packet, an APPLY on the edge of a start of packet, CLEAR_COUNTERS and
       a STRAY clear in the cycle of a stray event, a STATUS read during
       ingest, a header with sequence number 0xFFFF, ``o_irq``
   * - Reset
     - a reset with a bank busy and with a bank draining, a beat and an APB
       access completing at the second edge after reset
   * - Detector
     - a header beat 1 with a flag count and with a count of 255, and,
       marked by the model on a packet whose every beat matched, a packet
       the detector ran on, a tone flagged on an antenna that did not raise
       it, a flag count above 255, and an antenna that lost every known
       tone to flags

Three cases exist for coverage. ``release_start`` sweeps the gap between a
held packet's release and the next start of packet until they meet on one
edge. ``excise_every_tone`` lets excision remove every known tone of some
links of a packet, and ``floor_sweep`` walks the ``SIGMA2_FLOOR`` exponent
until it equals the link level's exponent.

Results
~~~~~~~

These figures were measured by ``make test`` and ``make coverage-report``
(the two steps of ``make coverage``) in the last ``.ci/run``, over 273 runs,
all of them passing. The tests beyond the prefix in ``tce_tapdet`` are
reached on every line and branch, and the unreached points are those of the
run before them.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Result
   * - Lines
     - 90%
     - 2,969 of 2,970 (99.9%)
   * - Branches
     - 90%
     - 860 of 866 (99.3%)
   * - Cover points
     - all
     - 71 of 71

Reading the RTL, we believe the points below cannot be reached by any
stimulus. They stay in the figures. The run above left 7 points unreached
(``tce_csr.sv`` line 164, ``tce_ingest.sv`` lines 242 and 474,
``tce_mem_banks.sv`` line 174, ``tce_out.sv`` lines 337 and 357 and
``tce_refill_forward.sv`` line 142), each a point of this list. The
default item of the sequencer's state case (``tce_seq.sv`` line 507) is in
``dv/coverage_waivers.txt``, because the detector step made it unreachable
when the state came to use all eight codes of its three bits. The list's
point for both banks QUEUED is not among the unreached ones since cases
were added with ``reset_during_apb``, ``tone_map_full_and_last`` and
``idle_while_discarding``, although the state did not occur in those cases
on the two-bank builds. Which case and build reach it has not been worked
out.

.. list-table::
   :header-rows: 1

   * - Point
     - Why it is not reached
   * - Counter saturation in ``tce_csr`` (``sat_add``)
     - It takes 2^32 events. The ``tce_csr_counters`` proof covers it.
   * - Saturation of the sample counts in ``tce_ingest`` (``add_saturate``)
     - A packet holds at most 4 x 512 x 4 = 8,192 samples, below 65,535.
   * - ``tce_ingest`` cause queue, a first cause while one is pending
     - A pending cause comes from a truncating start of packet, and the next
       truncation needs a clean start of packet first.
   * - ``tce_mem_banks``, both banks QUEUED
     - The sequencer would have to stay busy after its own bank left PROCESS
       for as long as it takes to drain that bank and fill it again.
   * - ``tce_mem_banks``, the overlap counter at all ones
     - Its assertion keeps it below ``OVERLAP_MAX``.
   * - ``tce_out``, a header beat held back for credit
     - The FIFO holds 8 beats, the header has 6, and it is empty when a
       packet starts.
   * - ``tce_out``, the ``default`` arm of the state ``case``
     - Every state has its own arm.
   * - ``tce_refill_forward``, L + P = 0
     - L is at least ``LMIN``, which is at least 1.

Formal proofs
-------------

``make formal`` runs every ``formal/*.sby`` file with SymbiYosys, ``JOBS``
at a time, and fails when any of them does not pass. There are 58 files,
57 proofs and one bounded run. A file with several tasks
(``tce_seq_credit``, ``tce_xform_stages`` and ``tce_xform_reorder``, 16
tasks in all) runs them one after another and passes only if every task
passes, so the 57 proofs hold 70 proof tasks. A proof that ends
undecided fails like a counterexample. Every proof here is unbounded. The
``abc pdr`` proofs hold in every reachable state, and the ``smtbmc`` proofs
are by k-induction, whose depth (1 to 6, and 22 for the tapdet noise run) is
the length of the induction window and not a limit on the cycles covered.
One run, ``tce_xform_bmc``, is bounded. It runs the whole engine with its
real stages for 64 cycles after reset, next to the engine contract proofs,
which replace the stages by their models (see "Unit contracts"). Each
harness but the counter proof's resets the design in its first cycle and
lets reset come back at any later cycle. Most harnesses take that reset
from ``formal/tce_formal_start.sv``. The block exponent, refill and bank
chain harnesses are read without their assertions, so they fold it into the
input rules that their check module assumes. Yosys reads immediate
assertions only, so each property is written in its harness as an assertion
over counters and flags, and the same property runs as concurrent SVA in
every top-level simulation (see below).

The units are proved against the bank state machine itself. The ingest,
output and sequencer harnesses instantiate ``tce_mem_banks`` next to the unit,
through ``formal/tce_formal_banks.sv``, which also holds the first-cycle reset,
the pulses that the bank proof allows and the ages of the sequencer's stages,
and drive the other transitions from free inputs restricted to those pulses.
The bank proof in turn assumes that each unit sends only those pulses and
finishes its stage in bounded time. The table shows where each of those
assumptions is proved.

.. list-table::
   :header-rows: 1

   * - Assumption of the bank proof
     - Proved by
   * - claim, abort and queue only on the banks and in the states allowed
     - ``tce_ingest``
   * - a packet in INGEST ends within a bound
     - ``tce_ingest``, counted from the end of the input packet
   * - drain start only with a READY bank and no DRAIN bank, release only
       with a DRAIN bank
     - ``tce_out_stream``
   * - process start and done, and the PROCESS bound
     - ``tce_seq`` and ``tce_seq_bound``
   * - ingest queues its banks in claim order (``tce_bank_chain`` only)
     - ``tce_ingest``

Ingest
~~~~~~

The harness keeps its own view of the input packet, written from the checks
in the interface specification: the expected tone index and symbol, and the
idle count. The packet ends in that view at the cycle after the handshake of
its last beat, of the first beat that fails a check, or of a start of packet
that truncates it, or at the cycle in which the idle count reaches
``IDLE_LIMIT``. A start of packet whose own first beat fails ends its packet
at once. The proof runs ``abc pdr`` twice, with two banks
(``tce_ingest``) and with one (``tce_ingest_one_bank``). ABC first rewrites
the model (``dc2``) and merges the signals that it proves equal in every
reachable state (``scorr``). Both steps keep the outputs' behaviour, and they
cut the time of ``pdr`` by a third to a half. Every configuration
field is free, and the active configuration can change at any cycle. The
sample data and the least-squares port are left out, because no control
decision reads them. The proof shows the following.

* A bank is INGEST exactly while a claimed packet is open.
* Once the packet has ended, its bank is queued or aborted within 7 cycles.
  A packet that passes every check is queued 7 cycles after ingest
  registers its last beat, while its last raw word is written, so its bank
  is QUEUED at the 8th rising edge after the edge that accepted that beat.
  An abort takes at most one cycle.
* Only a packet whose every beat passed its checks and whose last beat
  carried TLAST is queued, and such a packet is never aborted.
* A claim follows only a start of packet, and claim, abort, queue and raw
  writes go only to the banks and states the bank proof allows.
* Two banks are INGEST at the same time only while one of them is closing,
  that is, its packet has ended and it will be queued or aborted within 7
  cycles. The overlap that ``tce_mem_banks`` asserts on therefore comes only
  from those closing windows.
* The bank of the last claim is never queued while the other bank is INGEST,
  so banks are queued in claim order.

A packet has Nsym * N / 2 beats, and without ``IDLE_LIMIT`` its source may
pause without end, so the time from claim to QUEUED has no bound of its own.
With ``IDLE_LIMIT`` = L, each beat follows the previous one within L cycles or
the packet aborts. It follows that the bank leaves INGEST within
(Nsym * N / 2 - 1) * L + 7 cycles of its claim, and a source that never
pauses gives the same bound with L = 1. Simulation checks this bound
(``a_ingest_bound`` below).

Output
~~~~~~

The output proofs run at N = 64 with a free tone map and free Nrx and Nss, so
a tone takes one to four beats. The harness predicts the packet from the
draining bank's tone map: six header beats with indices 0 to 5, then every
used tone in increasing order, each in B beats j = 0 to B - 1, with TLAST on
the last beat only, or on header beat 5 when no tone is used. The work is
split into seven runs, all by k-induction. The two sample runs use
Bitwuzla, which proves them several times faster than Yices, and the others
use Yices. Three runs prove lemmas about the unit's own state. The place,
walker, round and data runs assume the pipeline lemmas, and the order and
stream runs assume all three, so no run relies on its own result. The lemmas read registers only, so they are proved
and assumed in every cycle after the first reset.

.. list-table::
   :header-rows: 1

   * - Run
     - Induction depth
     - What it proves
   * - ``tce_out_lemmas``
     - depth 6
     - The credit equals the beats in the read pipeline plus the FIFO fill,
       at most 8. The FIFO pointers agree with the fill. An idle output has
       nothing in flight. Only the newest beat in flight of a finished walk
       carries TLAST. A stage left empty while the walker could issue is
       covered by older beats in flight. The draining bank is the one in
       DRAIN.
   * - ``tce_out_place``
     - depth 6
     - A beat picked at random when it is issued stays unchanged, in the
       pipeline stage its age gives and then in the FIFO slot it was written
       to, with a count of older beats in front of it.
   * - ``tce_out_walker``
     - depth 3
     - The tones held by the walker are exactly the used tones whose beats
       are not all issued, in group order, and the walker's beat counter
       follows the last beat issued.
   * - ``tce_out_order``
     - depth 3
     - The walker issues the predicted packet: header beats 0 to 5, each used
       tone in increasing order in B beats, the last one marked, and nothing
       after it.
   * - ``tce_out_stream``
     - depth 6
     - Each handshake carries the beat issued that many beats earlier,
       unchanged, so nothing is lost, repeated or reordered under any TREADY
       pattern. TUSER and TLAST hold while stalled. TVALID is low outside a
       packet and never drops inside one before the TLAST handshake, and it
       rises at most 8 cycles after the drain start. With TREADY high at
       least once in every 4 cycles, a handshake comes at least every 4
       cycles. Drain start and release are the pulses the bank proof allows,
       and release comes exactly at the TLAST handshake.
   * - ``tce_out_round``
     - depth 2
     - Every beat in the read pipeline and at the tone select holds the
       stored samples of its own tone, beat and links, with its links' zero
       and shift controls, and the round stage gives the output conversion
       of those samples (``sat16(shift(m, -(e_W + S)))`` on I and Q, see
       the interface specification, "Output conversion") and the number of
       them whose I or Q saturates. Positions at or above Nrx * Nss and links
       with NO_TONES give zero.
   * - ``tce_out_data``
     - depth 2
     - Each data beat leaves the port with the data and TUSER that the round
       stage gave it, and the saturated-sample count at the TLAST handshake
       is the sum of the counts of every data beat that entered the FIFO.

The two sample runs model the estimate memory so that macro m returns, on
lane t, I = {address, t} XOR K_I and Q = m XOR K_Q, two cycles after the
address, for a key K chosen freely at reset and held. Each sample then names
its own place, and any 16-bit word stands in any place for some key. Link
exponents and NO_TONES are free in each bank's records and change only while
the bank is in PROCESS, and ``OUT_SCALE`` is free per packet, so the runs cover
every 8-bit exponent (beyond the specified -51 to 50) and every value of S
from -32 to 31. The reference conversion is written from the interface
specification in ``dv/tb/tce_tb_convert_pkg.sv``, apart from the RTL. It was
compared once, outside any make target, with the formula
evaluated in Python over every 8-bit exponent and every scale for ten
mantissas including both limits, and matched it. The RTL and the
specification agree, and neither run found a case where they differ. Together with the stream run,
which shows that every beat that enters the FIFO leaves exactly once, the
count reported at the TLAST handshake is the number of samples of the packet
whose I or Q saturates.

Together these give the drain bound. A packet has P = 6 + U * B beats for U
used tones, so with TREADY high at least once in every 4 cycles its TLAST
handshake comes at most 7 + 4 * P cycles after the drain start, and the bank
is FREE at the next edge. At N = 64 that is at most 1,055 cycles (U = 64
and B = 4, so P = 262). With TREADY
always high, a packet leaves at one beat per cycle after its first beat.

Planted faults in copies of ``tce_out`` check that these runs can fail: a
credit limit one too high, a FIFO read pointer that also moves on a stall, a
walker that repeats a tone in place of the next, TLAST one tone early, a
tone select one stage late, an estimate address one stage late, and link
controls taken from the wrong beat. Each left one of the runs unproved (the
lemma, walker, order or sample run), so ``make formal`` would fail on each.
These faults were run when the sample check was one run with every exponent
at zero. Against the present two sample runs, four more faults were run:
truncation in place of rounding, a saturation count that looks at I only, a
shift clamped at 15 in place of 16 (so -1 * 2^16 leaves unsaturated as
-32768), all left ``tce_out_round`` unproved, and a count of saturated beats
in place of samples left ``tce_out_data`` unproved. With ``CLOSE_MAX`` set
to 6 in a copy of its harness, the ``tce_ingest`` proof failed with a
counterexample. These fault runs were made outside ``make formal``.

Sequencer
~~~~~~~~~

The sequencer proofs show that a packet leaves PROCESS within a bound. The
harness runs ``tce_seq`` with the real bank state machine and replaces
refill, the engine and tapdet by what they promise. Every request that the
sequencer makes of them is an open request: a job on either channel, a block
to return, a decision and a noise result per inverse block, an excision
result and the antenna step. The harness answers open requests in any order
and at any time, but it must answer one once W cycles pass without an
answer. The contracts below, which are assertions in those units, limit every
answer to 122 cycles at N = 64, and the proof shows that the sequencer never
spends LINKS + 16 = 32 cycles with no request open, so W = 155 holds for the
real units.

The jammed-tone detector's scans are one more request, made once per packet
before any link starts. The harness ends them at will, and at the latest D =
Nrx (2 N/8 + 2) + 14 cycles after the start pulse, the scan bound of the
detector. At N = 64 that is 32 cycles at 1x1 and 50 at 2x2. The window and
quiet counts stand still while the scans run, so the scans add at most D
cycles to the packet and are not counted as an answer.

.. list-table::
   :header-rows: 1

   * - Unit
     - Contract, checked as SVA in every top-level case and in the unit's own testbench
     - Figure
     - Proof (see "Unit contracts")
   * - ``tce_refill``
     - a job offered on either channel is accepted within
     - 6 N/8 + 64 cycles
     - ``tce_refill_accept`` (N = 64) and ``tce_refill_accept_n128`` to
       ``tce_refill_accept_n512``, and ``tce_refill_accept_no_excise_n64``
       to ``tce_refill_accept_no_excise_n512`` in the ``EXCISION_EN = 0``
       build
   * - ``tce_refill``
     - blocks start in acceptance order, each after at most this many idle
       feed cycles
     - 3 N/8 + 48 cycles
     - ``tce_refill_feed`` (N = 64) and ``tce_refill_feed_n128`` to
       ``tce_refill_feed_n512``, and ``tce_refill_feed_no_excise_n64`` to
       ``tce_refill_feed_no_excise_n512`` in the ``EXCISION_EN = 0`` build
   * - ``tce_refill``
     - excision results in order, each within this many cycles of its
       acceptance or the previous result
     - max(6 N/8 + 64, 7 N/8 + 32) cycles
     - ``tce_refill_excise`` (N = 64) and ``tce_refill_excise_n128`` to
       ``tce_refill_excise_n512``. The ``EXCISION_EN = 0`` build has no
       passes.
   * - ``tce_xform``
     - whole blocks in order, the first word after the last input word and
       within this many cycles of the first
     - 2 N/8 + 32 cycles
     - ``tce_xform_stages``, ``tce_xform_reorder`` and ``tce_xform_chain_n64``
       to ``tce_xform_chain_n512``, every size
   * - ``tce_tapdet``
     - one decision per inverse block, after its last word
     - exactly 8 cycles
     - ``tce_tapdet_decision``
   * - ``tce_tapdet``
     - one noise result per inverse block, in order, within this many cycles
       of its last word or the previous result
     - 32 cycles
     - ``tce_tapdet_noise``, with at most 9 inverse blocks waiting
       (``tce_seq_credit``, every size)
   * - ``tce_tapdet``
     - the antenna step answered within
     - 16 cycles
     - ``tce_tapdet_antenna``
   * - ``tce_ingest``
     - the detector's done pulse after its start pulse, within
     - Nrx (2 N/8 + 2) + 14 cycles
     - ``tce_ingest_detect``

``tce_seq`` proves by k-induction (depth 3, Bitwuzla, like the other two
sequencer runs) that a QUEUED bank enters PROCESS
within 4 cycles when none is processing, that its start and done pulses are
legal for the bank state machine, that it never goes 32 cycles without an
open request, that a link gets at most 8 Niter - 2 answers, and that no job
is offered and no link starts while the scans run. Hand-written lemmas tie
each link record to its open requests. ``tce_seq_bound`` assumes those
results and proves by k-induction (depth 2) that PROCESS ends within (links *
(8 Niter - 2) + 2) * W + D cycles. That is 1,272 cycles at 1x1 with one
iteration, 2,512 with two, 4,080 at 2x2 with one and 9,040 with two. In
general W = max(6 N/8 + 64, 7 N/8 + 32, 5 N/8 + 82) + LINKS + 17, which gives
155, 195, 289 and 513 cycles at N = 64, 128, 256 and 512. The second term is
the excision bound, so the ``EXCISION_EN = 0`` build leaves it out and has 481
cycles at N = 512.

The proof covers N = 64, 1x1 and 2x2, one or two iterations, BETA and GAMMA
zero or not, any detector result, antennas with and without known tones, and
passes that remove every tone. Ingest claims, aborts and queues the other bank
freely, which includes an abort between two training symbols while a bank
processes, and the output drains at will. It leaves out other sizes, more than
four links, three or four iterations, the one-bank build, the contents of jobs
and results, and the inside of refill, tapdet, the engine and the detector,
whose contracts are proved apart (see "Unit contracts" and "Block exponents").
The window rule is argued from those contracts, and ``a_answer_window`` in
``tce_seq`` checks it in every case. The bank proof keeps its own abstract
bounds (8 cycles for ingest and processing) and counts from the claim.
``tce_bank_chain`` carries the unit figures instead. It runs the bank state
machine with the end of each input packet as a free event, as the ingest
harness sees it, and assumes what the unit proofs give: ingest closes the bank
within 7 cycles of that end (``tce_ingest``), the sequencer starts the oldest
QUEUED bank within 4 cycles once none is processing (``tce_seq``) and finishes
it within 9,040 cycles (``tce_seq_bound``, N = 64, 2x2, two iterations), and
ingest queues its banks in claim order (``tce_ingest``, which asserts that the
bank of the last claim is never queued while the other bank is INGEST). It
proves by k-induction (depth 2) that every bank whose packet has ended is
READY or FREE within 7 + 2 * (4 + 9,040) = 18,095 cycles of that end. A
hand-written bound on the cycles that each state still has to go (its own
stage, the other bank's turn when that one goes first, then its own start and
processing) makes the proof inductive. It ties the harness's copy of the last
claim to the bank state machine's own, so, like the block exponent runs, it
reads the RTL without its assertions and checks the conditions in a separate
check module. The drain does not enter, because READY counts as done, and the
drain bound depends on the sink and on the packet's size (see "Output"). The
figure holds for the configurations of the sequencer proof, whose largest
gives the 9,040 cycles, and for two banks. Larger configurations and the
one-bank build keep the argued chain.

In simulation, ``dv/tb/tce_tb_progress.sv`` checks in every top-level case
that a claimed bank reaches FREE or READY, a PROCESS bank READY, and a READY
bank FREE, within bounds computed from the packet's configuration, with the
PROCESS bound given by the formula above. It takes the excision term in
every build, so in the ``EXCISION_EN = 0`` build its window at N = 512 is 32
cycles longer than that build's own. An INGEST
bank counts a cycle only when a beat is accepted, when ``IDLE_LIMIT`` is not zero, or after the
packet's TLAST, and READY and DRAIN count only cycles with the sink ready. A
source or sink that stops therefore never fires the check, and it is armed
in every case. Its bounds are loose (181,602 cycles at 4x4, N = 512 and three
iterations with ``GAMMA`` at 0), so it finds hangs, not slowness.

Unit contracts
~~~~~~~~~~~~~~

The tapdet contracts are proved on the real unit for every size. The harness
(``formal/tce_tapdet_formal.sv``) instantiates ``tce_tapdet`` with its
submodules, resets it in the first cycle and lets reset return at any later
cycle. Sample data, exponents, tags, the link inputs of the antenna step and
every configuration field are free in every cycle. None of the contracts reads
them, so the script flattens the design, maps it to gates and removes every
gate outside the cone of the assertions and assumptions. This cuts the
squares, the products, the tap scan and the dividend and divisor paths of the
divider, which leaves about 200 flops. The size is one of the free
configuration fields, and a block needs only 8 words or more, so the runs
cover N = 64 to 512 at once. The harness assumes only these input rules:

.. list-table::
   :header-rows: 1

   * - Assumption
     - Given by
   * - A block opens on a word with ``i_first`` while no block is open, every
       later word of it comes without ``i_first``, and it closes on
       ``i_last``. A block has at least 8 words.
     - ``tce_xform``, which returns whole blocks of N/8 words with the tag on
       the first word (N is at least 64)
   * - ``i_antenna_start`` only while no antenna step is open
     - ``tce_seq``, which raises it only in ``SEQ_ANTENNA`` and waits for the
       answer in ``SEQ_ANTENNA_WAIT``
   * - At most 9 inverse blocks have ended without their noise result
     - ``tce_seq``, whose noise credit holds inverse jobs back
       (``tce_seq_credit``, every size and build, see below)

The three runs prove the three contracts of the table above.

* ``tce_tapdet_decision`` (``abc pdr``) shows that ``o_decision_valid`` is
  high exactly 8 cycles after the last word of each inverse block and at no
  other time, and that the decision carries the link of that block.
* ``tce_tapdet_antenna`` (``abc pdr``) shows that the antenna result comes
  only for an open step and within 16 cycles of ``i_antenna_start``.
* ``tce_tapdet_noise`` (k-induction, depth 22) shows that a noise result
  comes only while an inverse block is waiting for it, that the count of
  cycles with a block waiting and no result stays below 32, and that the
  results come in block order. For the order, the harness watches one block,
  chosen freely at its last word, and counts the older blocks still waiting.
  The result that comes once they have left carries the watched block's
  link. Hand-written lemmas make the induction close: the count of waiting
  blocks equals the blocks held in the scan pipeline, the noise pipeline, the
  request queue, the divider and the output register, the watched block sits
  at its place in that order, and the queue pointers and divider steps are in
  range. The lemmas read the unit's registers by hierarchical name, so this
  run reads the RTL and the harness together with ``SYNTHESIS`` defined,
  which leaves out the unit's own concurrent assertions. The gap is at most
  21 cycles from the last word when the divider is idle, and 10 cycles
  between results when requests queue. Run at depth 36, the induction
  closed with a window of 22 cycles, which is the depth the run now uses.
  Yices checks the base case and Bitwuzla the induction step, because each
  is the faster solver for its half.

The rule on waiting blocks is needed because the divider takes 10 cycles a
request while an inverse block at N = 64 can end every 8 cycles, and the
request queue holds 8. With at most 9 blocks waiting, the queue never
overflows.

The sequencer keeps this rule by construction. It counts every inverse job
from the cycle it is offered to refill until its noise result comes back,
and while 9 are owed it offers no inverse job, unless a result comes in that
cycle. Excision and forward jobs are never held. Because every block that
has left the engine without its noise result is still owed, tapdet can never
have more than 9 waiting, whatever the engine and refill timing. We count from
the offer because an offered job cannot be withdrawn.

``tce_seq_credit`` proves this by k-induction (depth 2) in each of the three
builds. Every input of ``tce_seq`` is free, so the run covers every N, link
count, iteration count, configuration and bank sequence at once. The harness
(``formal/tce_seq_credit.sv``) decodes the engine output as tapdet does and
assumes only these rules:

.. list-table::
   :header-rows: 1

   * - Assumption
     - Given by
   * - An inverse block starts on the engine output only while an accepted
       inverse job has no block yet, and blocks are framed by their first and
       last words
     - ``tce_refill``, one block per accepted job in acceptance order, and
       ``tce_xform``, whole blocks in order
   * - A noise result comes only while an inverse block waits for it
     - ``tce_tapdet_noise``

The run shows that the count equals the offered inverse job, plus the
accepted jobs whose block has not started, the open inverse block and the
blocks waiting for their result, and that it never passes 9. The noise run
and this run each assume the other's result. That is sound because the noise
result is a register output, so each run needs the other's property only in
earlier cycles. A bounded run of the same harness with the hold taken out of
a copy of ``tce_seq`` was made once, and it reached 10 owed results in 14
cycles, so the proof rests on the hold. In simulation, ``a_noise_owed`` in
``tce_seq`` checks in every case that the count stays at 9 or below and
covers the pending results of the link records.

The count from the offer is larger than tapdet's own count, because it also
holds the blocks still in refill and the engine. At N = 64 the credit is
therefore reached in ordinary 4x4 packets, where tapdet has at most 4 blocks
waiting, and it then holds an inverse job back for a few cycles. The table
gives the 4x4 cases of ``make test``. Apart from the two runs of
``noise_wait_4x4``, the credit held a job back in 15 runs, for 2 to 16 cycles
each. All 206 runs that existed before the credit give exactly the same
output and latency figures with it. In those 15 runs and in
``noise_wait_4x4``, a trace of the engine output and the noise results was
also compared once against the design without the credit, and every block and
every result came in the same cycle. A pattern in which a held job leaves
the engine input idle would cost a few cycles of latency, but it can never
lose a result.

.. list-table::
   :header-rows: 1

   * - Case
     - Sizes
     - Largest count waiting in tapdet
     - Cycles with an inverse job held
   * - ``basic_4x4_n64``, ``latency_n64``
     - N = 64
     - 4
     - 4
   * - ``latency_worst_n64``, ``latency_worst_detect_n64``
     - N = 64
     - 3
     - 0
   * - ``latency_excision``
     - N = 64 and 512
     - 3
     - 2
   * - ``latency_worst_no_excision``
     - N = 64 and 512
     - 4
     - 16
   * - ``latency_n512``, ``latency_worst_n512``,
       ``latency_worst_detect_n512``, ``excision_mix_n512``
     - N = 512
     - 1
     - 0
   * - ``noise_wait_4x4`` (four iterations, BETA = 0)
     - N = 64 to 512
     - 4
     - 20
   * - ``noise_credit_n64`` (12 packets, most of them with one
       iteration)
     - N = 64
     - 4
     - 75
   * - ``noise_credit_stalls`` (12 and 16 links, stopped and slow sink,
       detector on)
     - N = 64
     - 4
     - 78
   * - ``noise_credit_stalls_one_bank`` (its steps on the
       ``NUM_BANKS`` = 1 build, two packets dropped)
     - N = 64
     - 4
     - 64
   * - ``noise_credit_engine_idle`` (seven packets, each alone, see below)
     - N = 64
     - 4
     - 31

Every figure is the same in each build that runs the case. At the end of
every run, ``tce_tapdet`` prints the largest count since the last reset, and
``tce_seq`` the cycles since the last reset in which the credit held an
inverse job back. A first run of ``make test``, with the largest count
kept across resets, found at most 4 in every run, ``tb_tapdet`` included.

A held job costs latency only if the engine input is idle while it waits.
The testbench does not see when a job becomes ready, so ``tce_tb_credit``,
bound into ``tce_seq`` and ``tce_xform``, measures this from the outside.
The sequencer offers a held job in the cycle after the noise result that
frees the credit, so every hold is the tail of a run of cycles with 9
results owed, none returning and no inverse offer, and that run ends with a
result and then an offer. For each such run the monitor adds up its cycles,
those with no engine input word, and the busy cycles after the last idle one
(the free tail). At the end of every run it prints the totals. When the hold
count of ``tce_seq`` is larger than the free tail, a hold must have met an
idle engine input.

``noise_credit_engine_idle`` runs the formats in which the credit holds a
job, each packet alone with the sink always ready, on every build: 4x4
with three iterations at both prefixes, with antenna 0 erased and with
noise alone, then 4x4 with one iteration, 4x3 with four and 3x4 with two,
with ``BETA`` and ``GAMMA`` at 0. Each run at the limit lasts 8 to 10
cycles, and where its engine input is idle, that is in its first one to
four cycles and the last 4 to 8 are busy. Each packet holds jobs for 4
cycles (7 with one iteration), within the free tail of its own runs, and
the case holds for 31 cycles against a free tail of 100. The four packets at the latency format take
871 cycles (775 with antenna 0 erased) against the 1,280 of the interface
specification, the same as without holds at ``BETA`` = 0, ``GAMMA`` = 0.
``noise_credit_n64`` (75 held, free tail 186), ``noise_credit_stalls`` (78
and 188), ``noise_wait_4x4`` (20 and 70) and ``basic_4x4_n64`` (4 and 14)
agree.

Because a packet starts only with the engine idle and its run length does
not depend on the data, the timing of a packet is set by its format and by
the links that have no known tone. A search outside the repository ran one
packet of each format at N = 64 and 128 (Nrx and Nss of 2 to 4, four
symbols, one to four iterations, ``BETA`` 0 and 6.0), every set of one to
three erased antennas at 4x4 and N = 64 with one to four iterations, 3x4
and 4x4 packets with two to six used tones and a small ``BETA``, so that
links lose every tone in an excision pass (131 of those 144 packets have
such links), and 200 packets of random
formats, channels, interferers and erasures. It ran 600 packets on the
default build and the 128 with ``BETA`` at 0 on the ``EXCISION_EN`` = 0
build, all of them bit-exact against the model. The credit held jobs only at N = 64
with 12 or more live links and with ``BETA`` at 0 or one iteration, always
4 or 7 cycles, and never beyond the free tail. With ``BETA`` set, a link
waits for its noise result before its excision pass, so it never owes two.
No pattern was found in which a held job leaves the engine input idle, and
its cost in latency is therefore still unmeasured.

``tce_seq_noise`` still runs the sequencer harness (see "Sequencer") with the
lemmas and properties of ``tce_seq`` assumed, as ``tce_seq_bound`` does, and
proves by k-induction (depth 2) that the inverse blocks that have left the
engine without their noise result never number more than 9. At its sizes (at
most four links, one or two iterations) a link owes at most one noise result
per inverse job it has been offered, so neither count passes 8 there and the
credit never holds a job back. That follows from the link records and is not
a property of the run, which proves the bound of 9 only. A lemma of
``tce_seq`` ties the credit count to the harness's open requests.

The engine contract is proved in three steps at every size. Each stage of
the engine is first shown to match a small control model, and the engine is
then proved with every stage replaced by its model. The models are in
``formal/tce_xform_models.sv``. A delay model returns each valid bit, and
the tag that comes with it, exactly L cycles after they came in. The
reorder model starts a block's output 4 cycles after its last column write,
returns N/8 consecutive words with the tag it took at that write, and is
busy from that write to the last word. As in the exponent runs, each
harness reads the RTL without its assertions and a check module asserts the
harness's results. The reorder and chain check modules share
``formal/tce_formal_check.sv``, which resets the design in the first cycle,
assumes the input rules and asserts the lemmas and the contract. All three
use k-induction at depth 2 with Bitwuzla, which proves them several times
faster than Yices.

* ``tce_xform_stages`` has one task per stage: the delay-feedback stage at
  each span (32, 16, 8, 4, 2 and 1, so L is the span plus 1), the lane and
  the cross twiddle (L = 3) and the cross-lane butterfly (L = 8). Valid
  bits, tags and samples are free in every cycle. The stage must match the
  model's valid bit in every cycle and its tag whenever the bit is set. The
  lemmas tie the valid shift register, each entry of the tag delay line
  (the register file of spans 32 and 16, addressed from its write counter),
  the read register and the W8 pipeline to the model's line.
* ``tce_xform_reorder`` has one task per size. Word positions count up to
  N/8 - 1 and wrap, with any gap between words and a free position in the
  gaps, and the block tag is free. The size is free in the first cycle after
  reset while no word comes, which is what the engine's size register does.
  The buffer must match the model's block start, valid, first, last and busy
  in every cycle and its tag on every first word. The lemmas tie the read
  counter, the read tag and the read pipeline to the model's counts for the
  last two blocks.
* ``tce_xform_chain_n64`` to ``tce_xform_chain_n512`` run ``tce_xform`` with
  every stage replaced by its model (``formal/tce_xform_stand_ins.sv``), so
  that the input stage, the tag queue, the size register and the stage
  bypass are the RTL's own. Input blocks are N/8 consecutive words with free
  tags and samples. The harness keeps the age and tag of every block from
  its first input word to its first output word. The runs prove that each
  block's first output word comes exactly 33, 53, 86 or 151 cycles after its
  first input word, in order and with the block's tag, that blocks leave
  whole with ``o_last`` on the last word, that the engine is idle once every
  block has left, that the tag queue neither overflows nor underflows, and
  that the reorder buffer gets its words in the order its own run assumes.
  The lemmas place every word of every block in flight at its entry of the
  models' delay lines, match the tag queue entry by entry to the blocks not
  yet written to the reorder buffer, and tie the reorder model to the last
  block written.

The figures are the latencies that ``tb_xform`` measures, within the
contract's 48, 64, 96 and 160 cycles. The steps join without a gap. Each
stage run covers every input, valid or not, so what a stage returns with a
valid bit depends only on what came in with one, and the reorder run leaves
the position free between words. The samples, ``o_word`` and the tag on the
later words of a block are outside the contract. The output exponent has its
own run (see "Block exponents"), and ``tb_xform`` checks the samples against
NumPy.

``tce_xform_bmc`` still runs the engine with its real stages at N = 64, free
samples and tags and whole input blocks, for 64 cycles after reset (``abc
bmc3``). It is the one run in which the RTL stages and the engine's own
logic run together, and it is bounded. Before the stage models were written,
its harness (``formal/tce_xform_formal.sv``) was run once with ``abc pdr`` in
place of the bounded engine, outside ``make formal``, and did not decide in
400 s.

The refill contracts are proved on the whole unit at every N, in both builds
that the unit has. The
harness (``formal/tce_refill_formal.sv``) runs ``tce_refill`` with free jobs
on both channels, a free configuration apart from the size, and free data on
the LS port, the slot ports and the excision state. Its parameters give the
build (``EXCISION_EN``) and the size (``N_LOG``, where 4 leaves N free for
the run). The memory ports answer at their fixed latencies and the engine
input has no ready, so nothing in the unit's surroundings can hold it up and
no fairness assumption is needed. The design is reset in the first cycle,
and reset may come back at any later cycle. The harness assumes two rules of
the sequencer:

* N stays the same for the whole run, because ``tce_seq`` starts a bank
  only when the engine is idle;
* the LS channel carries excision passes and inverse feeds only, and no
  passes in the ``EXCISION_EN = 0`` build.

The bounds run to 112 cycles at N = 64 and 480 at N = 512, far beyond the
depth at which an induction closes, and ``abc pdr`` did not decide the
acceptance bound at N = 64 in 21 minutes (outside ``make formal``). We prove
them by k-induction of depth 1 instead, in two steps. A lemma run
(``tce_refill_lemmas`` and its variants) proves an invariant of the unit on
its own. The contract runs of the same size and build assume it and give
each bound a ranking, which is the number of cycles until the awaited event,
computed from the unit's state. The ranking falls by one in every cycle, so
the runs assert that the wait counter plus the ranking stays below the
bound. The invariant states the following:

* Every launched LS job sits in the read, alignment, refill, ramp or
  excision stages exactly where its age since the launch places each of its
  words, with the first, last and look-ahead flags of that word, and its
  record stays busy until the result of its last word. Without excision,
  no record holds a pass.
* The job ring, the block order and the forward queue agree. The order holds
  one entry per waiting inverse feed without a span and one per waiting
  forward job, and only an excision pass that slipped ahead of a scheduled
  feed is launched while still in the ring.
* A scheduled launch never comes before the reads in progress end. Every
  span given on the engine input ends by the free time that the scheduler
  keeps, that time is the end of the last span given, and a wait is never
  longer than the spans given before it require.

The rankings follow the scheduler:

* A new LS job waits for the oldest job record. A launched job frees it at a
  fixed age, a waiting excision pass launches when the reads in progress
  end, and a waiting inverse feed gets its span after the forward jobs ahead
  of it in the block order. A new forward job waits for the oldest queue
  entry, which launches after the LS feeds ahead of it. Their schedule is
  fixed by the ring, so the ranking replays it.
* The next excision result belongs to the oldest pass, where passes are
  ordered by their age and then by their place in the ring. A waiting pass
  is reached by replaying both channels in block order.
* The next block start is the earliest start of a launched or scheduled
  block, or the replayed start of the first entry of the block order. The
  run also proves that spans never overlap, and it ties the stages of the
  forward feed to the age of its last launch.

For the order, each run watches one block or pass, chosen freely when it is
accepted, and shows that the count of those still ahead of it equals the
number that start or finish before it. The result that ends the watch
carries the watched link. The lemmas read the unit's registers by
hierarchical name, so the runs read the RTL without its own assertions, as
the block exponent runs do, and check the conditions in a separate module
(``formal/tce_refill_check.sv``).

These runs make up the refill proofs. Each size has its own files, named
with the size (``_n128``), apart from the default build at N = 64, whose
files have no suffix.

.. list-table::
   :header-rows: 1

   * - Build
     - Sizes
     - Runs at each size
   * - default
     - N = 64, 128, 256 and 512
     - ``tce_refill_lemmas``, ``tce_refill_accept``, ``tce_refill_feed``
       and ``tce_refill_excise``
   * - ``EXCISION_EN = 0``
     - N = 64, 128, 256 and 512
     - ``tce_refill_lemmas_no_excise``, ``tce_refill_accept_no_excise``,
       ``tce_refill_feed_no_excise``

The figures proved are 6 N/8 + 64 cycles for acceptance on either channel
(112, 160, 256 and 448 cycles), 3 N/8 + 48 idle feed cycles (72, 96, 144
and 240) and max(6 N/8 + 64, 7 N/8 + 32) cycles between excision results
(112, 160, 256 and 480). The sequencer proof assumes the figures at N = 64.
The ``NUM_BANKS = 1`` build has the same refill unit, so these runs cover it
as well.

The excision bound needs its own term because a pass can wait behind more
work than any job waits for at acceptance. The worst case is easiest to see
at N = 512. A pass is accepted into the last free job record, behind a
refill feed, an interpolating feed and another refill feed. In the same
cycle a forward feed launches, and two more forward jobs sit ahead of the
three inverse feeds in the block order, so six blocks are queued for the
engine input. The forward block starts 6 cycles later, and the blocks follow
it back to back up to the interpolating feed. That feed cannot launch before
the refill feed ahead of it has finished its reads, and its latency is 12
cycles longer (22 against 10), so its block starts 12 cycles late. The last
refill block therefore starts 5 N/8 + 18 cycles after the acceptance, and its
feed launches 10 cycles before that. The pass launches when that feed's N/8
reads end and gives its result N/8 + 12 cycles later, 7 N/8 + 20 cycles
after its acceptance (468 cycles at N = 512).

The ring holds four records and the forward queue two jobs next to the one
feed under way, so no more blocks can be ahead of the pass. Jobs accepted
after it never go ahead of the feeds it waits for, and a pass ahead of it
restarts the count with its own result. Every other order of the three
feeds gives the result at least 10 cycles sooner, and a forward block
between two inverse feeds hides the 12-cycle loss. At N = 64 a feed that
has already launched can hold its block further out than a forward block
(an interpolating feed launched in the acceptance cycle starts its block 22
cycles later), but 6 N/8 + 64 leaves ample room there. At N = 256 and below,
7 N/8 + 20 fits inside 6 N/8 + 64, so the bound keeps that figure there. At
N = 512 the contract takes 7 N/8 + 32, which leaves 12 cycles of margin. At N = 512 the run also closes with the bound lowered to 7 N/8 +
20, so no job stream waits longer than the case above, and its induction
step fails at 7 N/8 + 14. Those two variants were run outside ``make
formal``, once with the gate-level script and again with the word-level one
that the run now uses, with the same results.

The acceptance bound has no such term. A new LS job waits for the oldest job
record only, which has no LS job ahead of it, so it waits for at most three
forward blocks and its own block (about 4 N/8 + 8 cycles), or for the reads
in progress and its own pass (about 2 N/8 + 13). A new forward job waits for
the older queued forward job to launch. That job can follow one forward
block under way and four inverse feeds, with two 12-cycle losses at most,
so it launches within about 5 N/8 + 25 cycles. Both stay below 6 N/8 + 64 at
every N, and the acceptance runs prove the figure at each size.

The harness can also leave N free (``N_LOG`` = 4), which no run of ``make
formal`` uses, because its lemma run alone took six minutes when it was run
once outside ``make formal``.

Planted faults show that each run can fail. They are deliberate test bugs,
each applied to a copy of one file outside the repository. The three
``tce_tapdet_noise`` faults were run again at depth 22 with the present
solvers. The first two still fail in the base case at step 20.

.. list-table::
   :header-rows: 1

   * - Fault
     - Run
     - Result
   * - decision taken from pipeline stage 5 in place of stage 6
     - ``tce_tapdet_decision``
     - counterexample from reset
   * - antenna pipeline of 13 stages in place of 6
     - ``tce_tapdet_antenna``
     - counterexample from reset
   * - request queue read one entry past its read pointer
     - ``tce_tapdet_noise``
     - counterexample from reset, on the watched-block lemma
   * - divider 12 steps longer
     - ``tce_tapdet_noise``
     - counterexample from reset, on the divider-step lemma
   * - divider started only with two requests queued
     - ``tce_tapdet_noise``
     - unproved: the induction step fails on the gap, whose first violation
       lies past the base-case depth, so ``make formal`` fails. At depth
       22, ``yosys-smtbmc`` names the failed assertion and then stops with
       an error while it writes the induction trace, with Bitwuzla or Yices
       on the step, so the run ends as ERROR rather than UNKNOWN.
   * - engine tag queue read at its write pointer
     - ``tce_xform_bmc``
     - counterexample, a block leaves with another block's tag at cycle 34
   * - tag line of the span-32 stage read one entry early
     - ``tce_xform_stages`` (span 32)
     - counterexample from reset at step 29, on the tag line lemma
   * - reorder buffer's first-word flag taken one read stage early
     - ``tce_xform_reorder`` (N = 64)
     - counterexample from reset at step 12, on the contract
   * - engine input routed to the span-8 stage for N = 256 in place of 128
     - ``tce_xform_chain_n128``
     - counterexample from reset at step 3, on the delay-line lemma

   * - excision result carrying the link of the next job record
     - ``tce_refill_excise``
     - unproved: the induction step fails on the order
   * - forward feed tag taken from the other queue entry
     - ``tce_refill_feed``
     - unproved: the induction step fails on the order
   * - bound of the harness lowered to 25 cycles for LS acceptance, 24 for
       the feed gap or 40 for the excision gap
     - ``tce_refill_accept``, ``tce_refill_feed`` or ``tce_refill_excise``,
       run as a bounded check from reset
     - counterexample from reset in each, so the waits of the real unit
       reach these values

Counters and status bits
~~~~~~~~~~~~~~~~~~~~~~~~

The 32-bit counters cannot reach 2^32 - 1 in simulation, because that takes
2^32 events and the testbench has no way to preload a counter. The
``tce_csr_counters`` proof covers them instead. Its harness runs ``tce_csr``
(``NUM_BANKS`` = 1) with free events, amounts, APB pins and reset, and
rebuilds every counter and status bit from the ports. The clears are taken
from the APB pins as the interface specification defines them: a write that
completes at the edge, to ``CTRL`` with ``CLEAR_COUNTERS`` in a strobed byte,
or to ``IRQ_STATUS`` with ones in a strobed byte. The bus is held to the APB
rules (an access phase follows a setup phase or a wait state of the same
access, with the address, data and strobes held). It proves at every edge:

* that each counter is zero after a reset or a clear, even when an event
  comes at the same edge;
* that it otherwise adds its event's amount and stays at 2^32 - 1 once it
  is there, also for the packet counters that add up to 65,535 at once;
* that a status bit is set by its event, cleared only by a clear without an
  event at the same edge, and that ``o_irq`` is the OR of the enabled bits.

Unlike the other harnesses, this one does not reset the design in its first
cycle. The counters and status bits start at any value, with only the
access under way restricted (no write pending and no access phase in the
first cycle). The induction closes at depth 2 (the file uses 4), so the
proof covers every starting value, 2^32 - 1 included. With ``sat_add`` made to wrap, with the
clear taken out of the counter reset, or with a status clear that wins over
its event, copies of ``tce_csr`` failed the proof with a counterexample.

``tce_csr`` carries the same properties as concurrent SVA in every top-level
case (``a_counter_clear``, ``a_counter_step`` and ``a_counter_stays_full``,
and ``a_event_wins_clear`` for the status bits). In simulation they check
every counter step but never see a counter at its limit.

Block exponents
~~~~~~~~~~~~~~~

The exponent ranges in the interface specification ("Block exponents") are
proved where each exponent is formed, on a harness of the unit that forms it
and from the ranges of that unit's inputs. Both runs read the unit's RTL
without its own assertions and check the same ranges as immediate assertions
in a separate check module.

``tce_refill_exp`` runs the LS job queue of ``tce_refill`` with free jobs and
free completions. Each accepted job is an excision pass or an inverse feed
with A(r) at most 2048, and a job that reads the previous estimate (an
excision pass, or a refill feed in iteration i > 1) carries an e_W of at most
13 (i - 1) - 2. The run proves by k-induction (depth 2) that e_LS lies in -14
to -2, and that e_F and e_X lie in -14 to 13 i - 15, so at most 37, both at
the acceptance and in the exponent held for the feed and its shifts.

``tce_xform_exp`` runs the reorder buffer of ``tce_xform``, where the output
exponent is formed, with free sample data and free buffer RAMs, whole input
blocks at one size N and block tags with an input exponent in -33 to 39 and 0
to n halving stages. It proves by k-induction (depth 3) that every block
leaves with e_out = e_in + h + sh - 4, less n for the inverse direction, with
sh in -15 to 6 and e_out in -61 to 50. An inverse transform with every stage
halving gives e_h in e_in - 19 to e_in + 2, and a forward transform with 1 to
n halving stages gives e_W in e_h - 18 to e_h + 11, so in -51 to 50.

Chained, the two runs give the table of the specification. An inverse
transform fed at e_F in -14 to 37 returns e_h in -33 to 39, the range the
engine accepts. The forward transform of the same iteration returns e_W at
most e_F + 13, that is 13 i - 2, which is the premise of the refill run for
the next iteration. Between the units the exponents are carried unchanged in
the sequencer's link records and the job fields. No proof follows that path,
so the assertions that check an exponent where it is only taken in stay
simulation only.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Exponent and range
     - Status
   * - ``tce_refill_jobs``, LS exponent at acceptance
     - e_LS, -14 to -2
     - proved by ``tce_refill_exp``
   * - ``tce_refill_jobs``, feed exponent at acceptance
     - e_F and e_X, -14 to 37
     - proved by ``tce_refill_exp``
   * - ``tce_xform``, output exponent of a block
     - -61 to 50
     - proved by ``tce_xform_exp``
   * - ``tce_xform``, input exponent of a block
     - -33 to 39
     - simulation only. The engine takes the exponent from the tag. An
       inverse block's exponent is e_F, in range by ``tce_refill_exp``, and a
       forward block's is e_h as the sequencer stored it, whose path is not
       proved.
   * - ``tce_refill_forward``, window feed exponent
     - e_h, -33 to 39
     - simulation only. The unit passes e_h from the job unchanged.
   * - ``tce_out``, exponent of a link while its tones are sent
     - e_W, -51 to 50
     - simulation only. The unit reads e_W from the sequencer's link
       records, and the output conversion is proved for every 8-bit
       exponent in any case.

The bound on A(r) that the refill run assumes comes from ``tce_ingest``,
which keeps the largest 12-bit magnitude of the antenna's samples in each
bank's record. ``tce_ingest_max`` runs ``tce_ingest`` with every input and
bank state free and proves by k-induction (depth 4) that A(r) of every bank
and antenna stays at or below 2048.

The ingest harnesses tie ``detect_start`` low, so they say nothing about the
jammed-tone detector. ``tce_ingest_detect`` runs the detector alone, with the
raw words, the record figures and the LS port free and the packet format held
from the start, as the PROCESS bank's configuration is. It proves by
k-induction (depth 4) that the done pulse comes exactly Nrx (2 N/8 + 2) + 14
cycles after the start and at no other time, and that raw reads are issued
only in between, for every N and Nrx. Lemmas tie the request counters and
every stage of the scan pipeline to the cycles since the start. With the
bound in the harness raised by one cycle, in a copy run outside ``make
formal``, the induction step failed.

Results
~~~~~~~

These times are per proof. ``make formal`` runs ``JOBS`` proofs at a time,
and in CI the proofs share the two slots with lint and elaboration. The last
whole run of ``make formal``, with all 57 proofs and the bounded run, passed
in 11 min 18 s at ``JOBS=2`` on a machine shared with layout runs. The rows
of the first table come from the earlier runs listed in the second, made
while the proofs of their time were fewer. The ``abc pdr`` times vary with
the load.

.. list-table::
   :header-rows: 1

   * - Proof
     - Engine
     - Result
     - Time
   * - ``tce_csr_counters``
     - k-induction, depth 4
     - pass
     - 2 s
   * - ``tce_mem_banks``
     - abc pdr
     - pass
     - 3 s
   * - ``tce_bank_chain``
     - k-induction, depth 2
     - pass
     - 1 s
   * - ``tce_ingest``
     - abc pdr after ``dc2`` and ``scorr``
     - pass
     - 115 s
   * - ``tce_ingest_one_bank``
     - abc pdr after ``dc2`` and ``scorr``
     - pass
     - 70 s
   * - ``tce_ingest_max``
     - k-induction, depth 4
     - pass
     - 29 s
   * - ``tce_ingest_detect``
     - k-induction, depth 4
     - pass
     - 2 s
   * - ``tce_out_lemmas``
     - k-induction, depth 6
     - pass
     - 3 s
   * - ``tce_out_place``
     - k-induction, depth 6
     - pass
     - 4 s
   * - ``tce_out_walker``
     - k-induction, depth 3
     - pass
     - 4 s
   * - ``tce_out_order``
     - k-induction, depth 3
     - pass
     - 5 s
   * - ``tce_out_stream``
     - k-induction, depth 6
     - pass
     - 7 s
   * - ``tce_out_round``
     - k-induction (Bitwuzla), depth 2
     - pass
     - 15 s
   * - ``tce_out_data``
     - k-induction (Bitwuzla), depth 2
     - pass
     - 7 s
   * - ``tce_seq``
     - k-induction (Bitwuzla), depth 3
     - pass
     - 13 s
   * - ``tce_seq_bound``
     - k-induction (Bitwuzla), depth 2
     - pass
     - 12 s
   * - ``tce_refill_exp``
     - k-induction, depth 2
     - pass
     - under 1 s
   * - ``tce_refill_lemmas``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 37 s
   * - ``tce_refill_accept``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 18 s
   * - ``tce_refill_feed``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 49 s
   * - ``tce_refill_excise``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 38 s
   * - ``tce_refill_lemmas_n128``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 41 s
   * - ``tce_refill_accept_n128``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 18 s
   * - ``tce_refill_feed_n128``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 43 s
   * - ``tce_refill_excise_n128``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 39 s
   * - ``tce_refill_lemmas_n256``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 42 s
   * - ``tce_refill_accept_n256``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 23 s
   * - ``tce_refill_feed_n256``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 36 s
   * - ``tce_refill_excise_n256``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 44 s
   * - ``tce_refill_lemmas_n512``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 53 s
   * - ``tce_refill_accept_n512``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 25 s
   * - ``tce_refill_feed_n512``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 35 s
   * - ``tce_refill_excise_n512``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 50 s
   * - ``tce_refill_lemmas_no_excise_n64``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 30 s
   * - ``tce_refill_accept_no_excise_n64``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 20 s
   * - ``tce_refill_feed_no_excise_n64``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 39 s
   * - ``tce_refill_lemmas_no_excise_n128``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 36 s
   * - ``tce_refill_accept_no_excise_n128``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 19 s
   * - ``tce_refill_feed_no_excise_n128``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 34 s
   * - ``tce_refill_lemmas_no_excise_n256``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 30 s
   * - ``tce_refill_accept_no_excise_n256``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 20 s
   * - ``tce_refill_feed_no_excise_n256``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 27 s
   * - ``tce_refill_lemmas_no_excise_n512``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 35 s
   * - ``tce_refill_accept_no_excise_n512``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 23 s
   * - ``tce_refill_feed_no_excise_n512``
     - k-induction (Bitwuzla), depth 1
     - pass
     - 29 s
   * - ``tce_xform_exp``
     - k-induction, depth 3
     - pass
     - 1 s
   * - ``tce_tapdet_decision``
     - abc pdr
     - pass
     - 2 s
   * - ``tce_tapdet_antenna``
     - abc pdr
     - pass
     - 2 s
   * - ``tce_tapdet_noise``
     - k-induction (Yices base case, Bitwuzla step), depth 22
     - pass
     - 26 s
   * - ``tce_seq_noise``
     - k-induction (Bitwuzla), depth 2
     - pass
     - 8 s
   * - ``tce_seq_credit``, three tasks
     - k-induction (Boolector), depth 2
     - pass
     - 3 to 4 s a task
   * - ``tce_xform_stages``, nine tasks
     - k-induction (Bitwuzla), depth 2
     - pass
     - 0 to 7 s a task (span 32)
   * - ``tce_xform_reorder``, four tasks
     - k-induction (Bitwuzla), depth 2
     - pass
     - 1 to 2 s a task
   * - ``tce_xform_chain_n64``
     - k-induction (Bitwuzla), depth 2
     - pass
     - 7 s
   * - ``tce_xform_chain_n128``
     - k-induction (Bitwuzla), depth 2
     - pass
     - 7 s
   * - ``tce_xform_chain_n256``
     - k-induction (Bitwuzla), depth 2
     - pass
     - 6 s
   * - ``tce_xform_chain_n512``
     - k-induction (Bitwuzla), depth 2
     - pass
     - 10 s
   * - ``tce_xform_bmc``
     - bounded, ``abc bmc3``, 64 cycles (not a proof)
     - no counterexample within 64 cycles
     - 37 s

.. list-table:: Earlier runs of the proofs
   :header-rows: 1

   * - Run
     - Proofs, plus the bounded run
     - Wall time
     - Load average
     - Rows taken from it
   * - first set
     - 20
     - 3 min 30 s
     - shared with other jobs
     -
   * - engine and sequencer noise runs added
     - 27
     - 9 min 5 s
     - about 20
     - those runs
   * - the four refill runs added instead
     - 24
     - 7 min 29 s
     - about 13
     -
   * - refill runs at N = 512 and in the ``EXCISION_EN = 0`` build added
     - 41
     - 15 min 23 s
     - 5 to 10
     -
   * - refill runs at N = 128 and 256 added as well
     - 55
     - 21 min 40 s
     - 5 to 10
     - every refill run
   * - the proofs with the detector
     - 21
     - 5 min 16 s
     - about 15
     - ``tce_seq`` and ``tce_seq_bound``. The older proofs took longer there
       than in the first table (``tce_tapdet_noise`` 207 s, ``tce_ingest``
       142 s).
   * - excision run at N = 512 added
     - 56
     - 29 min 17 s
     - 15 to 20
     - ``tce_refill_excise_n512``. The other excision runs took 136 to
       170 s there.
   * - the seven runs that read ``tce_seq`` or ``tce_tapdet``, with the
       noise credit, as ``make -j 2`` of their own targets
     - 7, without the bounded run
     - 1 min 55 s
     -
     - ``tce_seq_credit``. ``tce_seq`` took 72 s there, ``tce_seq_bound``
       34 s, ``tce_seq_noise`` 5 s and ``tce_tapdet_noise`` 62 s.

``tce_ingest`` took 79 s in an earlier run before the claim-order assertion
was added, and between 117 s and 157 s with it. With the jammed-tone
detector in ingest, ``tce_ingest`` took 181 s, ``tce_ingest_one_bank`` 133 s
and ``tce_ingest_max`` 67 s on a machine with a load average of about 20,
where ``tce_ingest`` without the detector took 176 s and ``tce_ingest_max``
10 s. The multipliers of the detector stay in the k-induction model of
``tce_ingest_max``.

Properties in simulation
~~~~~~~~~~~~~~~~~~~~~~~~

The same properties run as concurrent SVA in ``dv/tb/tce_tb_sva.sv``, bound
into ``tce_top`` in every top-level case of every build, and each failure
counts in the closing line. They watch the ports and the bank signals inside
``tce_top``, and they use the same bounds as the proofs. The conversion and
exponent properties are bound into the units that form them
(``dv/tb/tce_tb_out_convert.sv``, ``dv/tb/tce_tb_xform_exp.sv``,
``dv/tb/tce_tb_refill_exp.sv`` and ``dv/tb/tce_tb_ingest_max.sv``), and a
failure stops the case.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
     - Armed
   * - ``a_ingest_close``
     - a packet that has ended in the testbench's view is queued or aborted
       within 7 cycles
     - always
   * - ``a_ingest_queue``, ``a_ingest_queue_complete``,
       ``a_ingest_abort_incomplete``, ``a_ingest_open``
     - a complete packet is queued after exactly 7 cycles, only complete
       packets are queued and never aborted, and a bank is INGEST exactly
       while its packet is open
     - always
   * - ``a_ingest_queue_order``
     - the bank of the last claim is never queued while the other bank is
       INGEST
     - with two banks
   * - ``a_ingest_bound``
     - a claimed bank leaves INGEST within (Nsym * N / 2 - 1) * L + 7 cycles
     - while ``IDLE_LIMIT`` is not zero (L = ``IDLE_LIMIT``), or while the
       packet's source has not paused (L = 1)
   * - ``a_out_header``, ``a_out_tone_order``, ``a_out_in_packet``
     - each handshake is the predicted beat of the draining bank's packet,
       at any N, and no beat is valid outside a packet
     - always
   * - ``a_out_no_pause``, ``a_out_first_beat``, ``a_out_release``
     - TVALID does not drop before the TLAST handshake, rises within 8
       cycles of the drain start, and the bank is released exactly at the
       TLAST handshake
     - always
   * - ``a_out_fair_beat``, ``a_out_fair_drain``
     - a handshake at least every 4 cycles, and the TLAST handshake within
       7 + 4 * P cycles of the drain start
     - while the sink has had TREADY high at least once in every 4 cycles
       since the drain start
   * - ``a_out_convert``, ``a_out_sat_count``
     - each data beat at the round stage is the output conversion, with the
       reference of the proofs, of the samples the tone select took from the
       estimate memory, and the packet's saturated-sample count at the TLAST
       handshake is the number of those samples whose I or Q saturates
     - always
   * - ``a_xform_exp_formula``
     - every transform block leaves at e_in + h + sh - 4, less n for the
       inverse, with sh from -15 to 6
     - always
   * - ``a_feed_iteration``
     - e_F and e_X are at most 13 i - 15 in iteration i
     - always
   * - ``a_antenna_max``
     - A(r) of every bank record is at most 2048
     - always

``a_ingest_close`` needs no arming of its own, because the testbench's view
ends a packet only at an event (a beat or the idle limit). With
``IDLE_LIMIT`` at zero and a source that stops inside a packet, that packet
never ends in this view and ``a_ingest_bound`` is disarmed, so neither
check says anything about it. Inside
the RTL, ``tce_ingest`` also asserts that a packet's last beat reaches the
queue exactly 7 cycles later, and ``tce_out`` that its first beat comes
within 8 cycles of the drain start, that TVALID does not pause and that the
FIFO holds only the TLAST beat at release.

A run of ``basic_4x4_n64`` and ``abort_truncated_idle`` with the ingest bound
set to 6 and the first-beat bound set to 7 fired ``a_ingest_close``,
``a_ingest_queue`` and ``a_out_first_beat`` in both, so both bounds are
reached in simulation.

A run of ``basic_4x4_n64`` with the rounding offset taken out of the
reference conversion fired ``a_out_convert``, so that check is live.

Both runs were made on changed copies of the testbench, outside ``make
test``.

Planted faults
--------------

The mutant table ``dv/mutants.tsv`` holds one-line faults that are planted on
purpose, to show that the tests can fail. For each row ``make mutants`` copies
the tree under ``build/mutants``, writes the row's new text over its line in
the copy, builds the testbench there and runs the row's test. A row is killed
by a failed check, an assertion or the cycle watchdog, and a build error or a
wall-clock time-out is no kill. A row whose fault cannot change the ports is
proved equivalent with eqy instead (``make equiv``, one
``formal/eqy/tce_mut_<id>.eqy`` per row).

The first 30 rows were drawn across the units by ``make mutants-draw``, which
runs shuf on a seeded random source, half of them on control lines. They
are M01 to M31 without M12, which left the table when a change of the
sequencer removed its line, and M31 was drawn in its place. Of these, 29
are killed and M23 is proved equivalent.

Rows M32 to M43 cover the logic added after that draw: the jammed-tone
detector, the power sums in ``tce_ingest``, the DETECT state and the noise
credit in ``tce_seq``, and CFG3 with GAMMA in ``tce_csr``. We found these
lines with ``git blame`` and listed them as file ranges in
``dv/mutant_lines.txt``, and ``make mutants-draw-lines`` draws from those
ranges alone, with the same seed and operators, six control lines and six
data lines. The ranges hold 118 lines that an operator applies to, 84 of them
in ``tce_ingest_detect.sv``, and all twelve rows fell in that file. The CFG3
lines hold no such line, so the register side of GAMMA has no row, and the
DETECT state and the noise credit got none in this draw.

.. list-table::
   :header-rows: 1

   * - Row
     - Line of ``tce_ingest_detect.sv``
     - Fault
     - Result
     - Test
   * - M32
     - 375, ``gamma_low_valid_r``
     - ``&&`` to ``||``
     - survived, waived
     - every default case
   * - M33
     - 227, ``o_raw_re``
     - ``!=`` to ``==``
     - killed (assertion)
     - ``abort_free_edges``
   * - M34
     - 238, ``running_r``
     - condition inverted
     - killed (assertion)
     - ``strobes_w1s_w1c``
   * - M35
     - 454, ``count_tone_r``
     - condition inverted
     - killed (checks)
     - ``strobes_w1s_w1c``
   * - M36
     - 373, ``gamma_high_valid_r``
     - reset value 1
     - survived, waived
     - every default case
   * - M37
     - 176, first scan antenna step
     - condition inverted
     - killed (assertion)
     - ``strobes_w1s_w1c``
   * - M38
     - 251, censoring limit for one and two symbols
     - ``2'd0`` to ``2'd1``
     - killed (checks)
     - ``detect_equal_taps``
   * - M39
     - 290, tone power of symbols 1 and 3
     - index ``[0]`` to ``[1]``
     - killed (checks)
     - ``detect_equal_taps``
   * - M40
     - 520, flag pipe
     - index ``[2]`` to ``[1]``
     - killed (checks)
     - ``strobes_w1s_w1c``
   * - M41
     - 156, ``group_top``
     - ``-`` to ``+``
     - killed (assertion)
     - ``strobes_w1s_w1c``
   * - M42
     - 233, ``running_r``
     - reset value 1
     - killed (assertion)
     - ``abort_free_edges``
   * - M43
     - 363, kept sum
     - index ``[0]`` to ``[1]``
     - killed (checks)
     - ``detect_corners``

Each killed row names the cheapest case that kills it, by the CPU time of
each case on the unchanged tree, after a run of every default case on the
row's copy. Because GAMMA resets to 12, the detector runs in nearly every
packet, so a register case such as ``strobes_w1s_w1c`` catches most faults of
its control. The faults in the censoring limit and the power sums are caught
by few cases: M38 by ``interferers`` and three detector cases, M39 by five
detector cases and M43 by two (``detect_corners`` and ``detect_random``).

M32 and M36 passed every case of the default and ``NUM_BANKS`` = 1 builds
when they were drawn (153 runs), and ``make mutants`` runs them against
every default case. We believe both are equivalent at the ports. Each one adds writes
of GAMMA Pkept and of the live flag for an antenna. M32 writes them after
every word of the first scan rather than after the antenna's last word, and
M36 writes once in the cycle after a reset. The second scan reads an
antenna's value only after the antenna's last word of the same first scan
has written it, and N_LOG and Nrx do not change during the scans, so every
value read is the one the original writes.

An eqy proof of each row was tried on the detector alone, with N_LOG and Nrx
held while the scans issue requests and both copies started from one reset
cycle. The scan control, its tags, GAMMA Pkept, the live flags and the group
results were left unmatched, and each partition ran ``scorr`` and then PDR.
For both rows 56 of the 57 partitions were proved, among them the flag
file, the flagged counts and the last known tones (up to 6.5 min each at
``JOBS`` = 2). The partition of the raised row that the antennas of a group
share was still undecided when the runs were stopped, after 42 min for M36
and 37 min for M32 (wall time, on a machine shared with layout runs), so
neither row is proved. Both stay in the table as survived, waived with
this reason, and are listed among the known issues.

The twelve rows ran in 5 min 1 s at ``JOBS`` = 2 against every default case,
of which 136 s built and ran the cases on the unchanged tree, and again in
2 min 11 s one at a time against their named cases. Each copy built in 10 to
64 s.

Because the draw of M32 to M43 left the DETECT state and the noise credit of
``tce_seq``, the neighbour test in ``tce_ingest_detect_near.sv`` and the power
sums of ``tce_ingest`` without a row, ``make mutants-draw-groups`` draws again
from the same ranges with a stated count per file: four rows in
``tce_seq.sv``, two in ``tce_ingest_detect_near.sv`` and two in
``tce_ingest.sv`` (``MUTANT_GROUPS`` in the Makefile, seed 1). It runs shuf
on the same seeded source once per file and kind. Half of the eight rows are
on control lines. The ``tce_seq`` ranges hold control lines only, so its four
rows are all control, and the other two files take data lines to keep the
half. These are M44 to M51, added to the table before any run.

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Fault
     - Result
     - Test
   * - M44
     - ``tce_seq.sv`` 502, DETECT state exit
     - condition inverted
     - killed (assertion)
     - ``drain_under_stall``
   * - M45
     - ``tce_seq.sv`` 308, noise results owed
     - ``-`` to ``+``
     - killed (assertion)
     - ``drain_under_stall``
   * - M46
     - ``tce_seq.sv`` 598, flagged count clear in INIT
     - ``==`` to ``!=``
     - killed (assertion)
     - ``detect_flags_empty_antenna``
   * - M47
     - ``tce_seq.sv`` 564, ``o_detect_start``
     - ``&&`` to ``||``
     - killed (assertion)
     - ``abort_free_edges``
   * - M48
     - ``tce_ingest_detect_near.sv`` 90, window tag
     - ``&&`` to ``||``
     - killed (assertion)
     - ``drain_under_stall``
   * - M49
     - ``tce_ingest_detect_near.sv`` 116, neighbour sum
     - index ``[0]`` to ``[1]``
     - killed (checks)
     - ``detect_equal_taps``
   * - M50
     - ``tce_ingest.sv`` 779, power of a beat's two tones
     - index ``[1]`` to ``[0]``
     - killed (checks)
     - ``detect_limits_symbols``
   * - M51
     - ``tce_ingest.sv`` 777, Q power of a tone
     - index ``[1]`` to ``[0]``
     - killed (checks)
     - ``detect_limits_symbols``

All eight are killed, and each names its cheapest failing case by the same
rule as M32 to M43. The four ``tce_seq`` rows and M48 fail only on
assertions (the DETECT handshake in ``tce_top``, the noise count, the flagged
counts and the detector's test words), in 28 to 108 of the 108 default
cases of that time, so a short drain or register case is the cheapest. The
data rows are caught by few cases. M49 fails six detector cases and
``noise_credit_stalls``, M50 four detector cases and M51 three, and
``detect_corners`` and ``detect_random_decisions`` catch all three rows.

The eight rows ran in 3 min 55 s at ``JOBS`` = 2 against every default case,
each row stopping at its first failure, of which 173 s built and ran the
cases on the unchanged tree. Against their named cases they ran again in 46 s,
with the unchanged tree's builds already in place. Each copy built in 10 to
15 s.

The tests beyond the prefix in ``tce_tapdet`` came after these draws. Their
lines, numbered as at the draw, are a section of ``dv/mutant_lines.txt``, and
``MUTANT_GROUPS`` drew six rows from them with the same seed and operators.
These are M52 to M57, three on control lines and three on data lines. M54
left the table when the noise and excess tests below removed its line (391,
the decision on the tests beyond the prefix, condition inverted), and the
other five moved with their lines.

.. list-table::
   :header-rows: 1

   * - Row
     - Line of ``tce_tapdet.sv`` at the draw
     - Fault
     - Result
     - Test
   * - M52
     - 249, pair maximum of the inner region
     - ``>`` to ``>=``
     - equivalent (``make equiv``)
     - ``formal/eqy/tce_mut_m52.eqy``
   * - M53
     - 155, head word
     - ``<`` to ``<=``
     - killed (checks)
     - ``tb_tapdet``
   * - M55
     - 104, 3 CP
     - ``+`` to ``-``
     - killed (checks)
     - ``tb_tapdet``
   * - M56
     - 250, pair sum of the inner region
     - ``+`` to ``-``
     - killed (assertion)
     - ``tb_tapdet``
   * - M57
     - 95, end of the head at CP = N/4
     - ``4`` to ``5``
     - killed (checks)
     - ``tb_tapdet``

M52 changes which of two equal powers the pair maximum takes, which never
changes its value, and eqy proves the copy equal to the original on all 675
partitions of the present file, with the link and antenna noise submodules
read as black boxes with shared outputs. The four products and their
compares carry no row, because no operator of the draw applies to a
multiply, and the line of the compares starts with a parenthesis, which the
draw skips. ``tb_tapdet`` checks them at their boundaries instead (see "Test
cases").

The formatter changed only the spacing of the line of M55 (3 CP), so the
draw no longer found its text and would have dropped the row although the
line is still there. The row's old and new text now carry the new spacing,
and the draw then moved it to line 115.

The noise and excess tests against the far region moved the lines of that
section, so its ranges stay in ``dv/mutant_lines.txt`` as comments and take
no part in a later draw. Left in, they would have pointed at other lines of
the file and counted none of M52 to M57 towards the group. A new section
lists the lines that the far region added, numbered as at the draw: its
constants and lane mask, the far pair and quad sums, the products and word
sums of stage 5, the three bound accumulators, the new compares, the tail
bound and the decision chain. The far sum that only the simulation checks
of the bounds use is left out. The ``tce_tapdet.sv`` group of
``MUTANT_GROUPS`` stays at six, which now counts the rows on these lines,
and ``make mutants-draw-groups`` drew M58 to M63 from them, three on control
lines and three on data lines. A second run of the draw adds no row. M59
(465, excess test against the far region), M61 (411, flat bound
accumulator) and M62 (376, far product of the excess bound) left the table
when the floor tests below removed their lines, and the other three moved
with their lines.

.. list-table::
   :header-rows: 1

   * - Row
     - Line of ``tce_tapdet.sv`` at the draw
     - Fault
     - Result
     - Test
   * - M58
     - 503, echo test
     - ``>`` to ``>=``
     - killed (checks)
     - ``tb_tapdet``
   * - M60
     - 512, decision on the echo test
     - condition inverted
     - killed (checks)
     - ``tb_tapdet``
   * - M63
     - 132, shift by N/4 at N = 512
     - ``7`` to ``8``
     - killed (assertion)
     - ``tb_tapdet``

M58 is caught by the blocks of ``tb_tapdet`` that sit exactly on the
boundary of its test and by the all-zero blocks, whose echo product and
limit are both zero. On the present RTL M58 fails 335 and M60 fails 6,477 of
the 16,545 checks. The shift of M63 now also scales the floor tests below, so
the row stops at the assertion that compares the floor registers with plain
sums. On a copy with that assertion taken out, 690 checks fail, among them
the tie blocks of the echo test at N = 512.

The floor tests replaced the far region and moved the lines of that section,
so its ranges stay in ``dv/mutant_lines.txt`` as comments, as the ranges of
the tests beyond the prefix did. A new section lists the lines that the
floor tests added, numbered as at the draw: the widths and tap counts, the
shift by N/8, the region flags of each quad, the floor and edge words, the
two floor sums and the first-minus-last sum, the floor choice with its bases
and products, the rule 3 and rule 5 compares, and the two lines of the
decision chain that changed. Lines whose spacing alone changed are left out,
and so is the simulation-only check of the floor registers. The
``tce_tapdet.sv`` group of ``MUTANT_GROUPS`` stays at six, and ``make
mutants-draw-groups`` drew M64 to M69 from these lines, three on control
lines and three on data lines. A second run of the draw adds no row.

.. list-table::
   :header-rows: 1

   * - Row
     - Line of ``tce_tapdet.sv`` at the draw
     - Fault
     - Result
     - Test
   * - M64
     - 232, middle region flag of a quad
     - ``4'd10`` to ``4'd11``
     - killed (assertion)
     - ``tb_tapdet``
   * - M65
     - 595, decision on the excess test
     - condition inverted
     - killed (checks)
     - ``tb_tapdet``
   * - M66
     - 520, tail clause of the excess test
     - ``>`` to ``>=``
     - killed (assertion)
     - ``tb_tapdet``
   * - M67
     - 142, shift by N/8 at N = 128
     - ``4'd7`` to ``4'd8``
     - killed (assertion)
     - ``tb_tapdet``
   * - M68
     - 467, 4 Sinner + Snoise
     - ``+`` to ``-``
     - killed (assertion)
     - ``tb_tapdet``
   * - M69
     - 516, inner clause of the excess test
     - ``+`` to ``-``
     - killed (assertion)
     - ``tb_tapdet``

M65 fails 4,261 of the 16,545 checks. The other five stop at the assertion
that compares the floor registers and tests with plain sums over tap
indices. On copies with that assertion taken out, the model checks catch
each of them as well, with 172 to 1,406 failed checks. M66 is then caught
by the blocks that sit exactly on the tie of the tail clause, at every N,
and by some of the full-scale blocks. M67 leaves two case items for ``4'd8``, so the shift at N = 128 falls to
the default and the one at N = 256 takes the faulty item. The two floor
products carry no row, for the same reason as the four products above.

All 20 rows of the tapdet unit, M64 to M69 and the rows that moved among
them, ran again on the present RTL in 7 min 34 s with ``make mutants
MUTANT_UNITS=tapdet`` at ``JOBS`` = 2, of which 33 s built and ran
``tb_tapdet`` on the unchanged tree. Each copy built in 19 to 32 s, and the
eqy proof of M52 took 73 s. The other 44 rows were not run again after the
floor tests. Their last run, on the RTL with the far region, took
49 min 11 s against their named tests on a machine shared with layout runs,
and each kept its result. The table now holds 64 rows: 60 are killed, M23
and M52 are proved equivalent, and M32 and M36 survive with their waivers.

Netlist checks
--------------

Before a release, ``make netlist`` checks the gate-level netlist of the whole
block. It first brings the ``make synth`` netlist up to date, which reruns
synthesis only when the RTL has changed. It then runs two checks, both with
the RAM macro models in ``dv/tb/tce_nl_macros.v``:

- ``basic_4x4_n64`` through the top-level testbench in Verilator, with
  ``TCE_NETLIST`` defined so that the testbench instantiates the netlist,
  random initial state and the port and bank assertions bound to ``tce_top``.
  Every output beat must match the model exactly, as in the RTL run.
- leaving reset in Icarus (``dv/tb/tb_netlist_reset.v``) with the ASAP7
  Verilog cell models, where every flop and RAM word starts unknown and data
  inputs stay unknown while their valid or select is low. TREADY, TVALID,
  TLAST, PREADY, PSLVERR and ``o_irq`` must be known and at their specified
  values in every cycle from the first edge of a four-cycle reset to 400
  cycles after it, with an ID read in the first cycle after reset and a
  write to ID that must fail. Icarus does not parse the package's
  struct-constant syntax, so this bench reads only the netlist.

The whole block does not fit one Verilator build. Even with every cell
replaced by plain gates, Verilator's front end took 7.8 GB for it. The
top-level case therefore builds the netlist module by module:

1. The netlist is split into one file per module. Synthesis names each
   module after its instance (``tce_xform_sdf$tce_top.u_xform.u_d4``), and the
   split renames it to a plain name (``tce_xform_sdf_tce_top_u_xform_u_d4``).
2. Yosys replaces the standard cells of each module by the functions of
   their ASAP7 Liberty views, in one run per module, with the modules below
   it read as black boxes.
3. Every subtree of 1 to 12 MB of netlist text becomes a block. These are
   the units and the submodules of ``tce_xform`` and ``tce_refill``, 20 blocks in
   all. Each block is verilated into a library of its own
   (``verilator --lib-create``) and then compiled in a separate step.
4. The testbench build links the 20 libraries with ``tce_top``, the own logic
   of ``tce_xform`` and ``tce_refill``, and their small submodules.

Synthesis splits each vector between the units into one wire per bit
(``bank_state[0]`` to ``bank_state[5]``), so step 2 joins these wires of
``tce_top`` back into vectors under their RTL names for the bound checkers. A
module or block whose netlist text has not changed is not converted or built
again. To see that the case reads the netlist, we inverted one TDATA bit in
a copy of the ``tce_out`` gate file, and the same case then failed 214 of its
268 checks.

Each check has a memory figure, 8 GB for the top-level case and 12 GB for
the reset check. The machine must have that much available when the check
starts. Steps that run side by side (two at a time with ``JOBS=2``) share the
figure equally, and a step whose processes together hold more than its share
is stopped. The target fails when a tool, the netlist or a closing line is
missing, when a step crashes, is stopped or times out, and when the memory
is not available. ``scripts/netlist.py --netlist FILE`` runs the same checks
on a netlist that is already there, and ``--memory-limit`` gives another
figure.

``make netlist`` stays out of CI because synthesis alone takes about an hour
(first row of the table below). It is run before a release, on a machine
with at least 12 GB available. Both checks run the default build only, because the reduced
builds are not synthesized, and both run with zero delays, so they check
function and not timing. The table gives the steps as measured with
``JOBS=2`` on the netlist of its first row, on a machine shared with layout
runs.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall time
     - Peak memory
     - Command
   * - Whole-block synthesis, 836,824 cells, of the RTL with the tests
       beyond the prefix in tapdet
     - 1 h 0 min
     - 4.7 GB
     - ``make synth``
   * - Split into 106 module files
     - 10 s
     - 0.2 GB in the script itself
     - ``make netlist`` (top-level case)
   * - Standard cells to gates, 106 Yosys runs, two at a time
     - 146 s, longest run 33 s
     - 1.28 GB in the largest run (the jammed-tone detector)
     - same
   * - Verilation of 20 blocks, two at a time
     - 306 s, longest run 82 s
     - 1.43 GB in the largest run (the lane twiddles of ``tce_xform``)
     - same
   * - C++ compile of 20 blocks at ``-O0``, two at a time
     - 495 s, longest run 104 s
     - 0.56 GB in the largest run
     - same
   * - Testbench build and link
     - 244 s
     - 4.61 GB
     - same
   * - ``basic_4x4_n64`` run on the netlist, 268 checks passed
     - 15 s
     - 0.08 GB
     - same
   * - Icarus build of the netlist and harness
     - 82 s
     - 8.77 GB
     - ``make netlist`` (reset check)
   * - Icarus reset run, 407 checked cycles, 2,444 checks passed
     - 116 s
     - 3.17 GB
     - same
   * - Both checks from an empty build folder, synthesis already done
     - 23 min 38 s
     - 8.77 GB in its largest step
     - ``make netlist``
