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
the script is a check of its own.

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
idle gap must stay at least four cycles away from ``IDLE_LIMIT``. A reset with
packets still inside the block marks them optional. It needs a stopped sink,
or ``cuts_output`` on a reset that follows a ``LATCHECK`` of a long packet.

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

The testbench reads ``builds``, ``seed``, ``watchdog`` and ``known_issue``.
The other keys belong to the generator.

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
     - the case runs and is reported, but its failure does not fail CI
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
     - ``cycles``, ``cuts_output``
     - reset, then the model's reset values
   * - ``config``
     - ``n_log``, ``cp_eighth``, ``nrx``, ``nss``, ``nsym``, ``niter``,
       ``precursor``, ``lmin``, ``out_scale``, ``beta``, ``long_ratio``,
       ``sigma2_floor`` ([mantissa, exponent]), ``idle_limit``, ``cover``,
       ``tone_map`` (``standard``, ``random`` with ``density``, ``none`` or
       16 words), ``training`` (``random`` or 32 words), ``slice``, ``apply``
     - writes CFG0 to CFG2 and the named registers and tables, then APPLY
       unless ``apply`` is false. ``slice`` keeps only part of the writes.
   * - ``write``, ``read``
     - ``addr`` (number or register name), ``data``, ``strb``, ``err``
     - one access, the expected result taken from the model. ``err`` is
       what the case expects and is checked against the model.
   * - ``read_all``
     - none
     - reads every register and table word
   * - ``apply``, ``clear_counters``
     - none
     - writes CTRL
   * - ``packet``
     - ``kind`` (``channel``, ``noise``, ``railed``), ``channel`` (``taps``,
       ``offset``, ``extra`` as [delay, amplitude] pairs), ``snr_db``,
       ``backoff``, ``rms``, ``interferers`` (``tones``, ``level_db``,
       ``signs``, ``antennas``), ``erase`` (``antenna``, ``symbols``,
       ``tones`` or ``fraction``), ``abort`` (``cause``, ``at``, ``tail``),
       ``cut``, ``gaps``, ``during``, ``latency``, ``excise_every_pass``,
       ``excise_last_pass``, ``label``
     - one packet with the active configuration. ``abort`` tampers with beat
       ``at`` (``first``, ``middle``, ``before_last``, ``last`` or a number)
       and keeps the ``rest``, ``none`` or a number of the beats after it.
       ``cut`` sends only the first beats. ``gaps`` and ``during`` put idle
       cycles or further steps after a beat. An interferer reaches every
       antenna, or those in ``antennas``. It takes a random phase on each
       symbol and antenna, or with ``signs`` one phase per antenna times a
       factor per symbol (one list for all antennas, or one list per
       antenna). ``excise_every_pass`` makes generation fail unless every
       link of the packet excises a tone in every iteration after the first.
       ``excise_last_pass`` (a string of 0 and 1, link 0 first) relaxes the
       last iteration to exactly the links marked 1.
   * - ``random_packets``
     - ``count``, ``n_log``
     - configurations, tone maps and training drawn from the seed, one
       packet each
   * - ``stray``
     - ``count``, ``tlast``
     - beats without a start of packet
   * - ``idle``, ``sink``, ``waitout``
     - ``cycles``, ``percent``, ``leave`` and ``max_cycles``
     - the script commands of the same name. ``waitout`` waits for all but
       ``leave`` of the packets still expected.
   * - ``poll_busy``, ``poll_free``
     - ``banks``, ``max_cycles``
     - polls STATUS until the banks are READY or DRAIN, or all FREE
   * - ``irq``
     - none
     - checks ``o_irq``

Running
-------

Every command runs from the repository root.

.. code-block:: sh

   PYTHONPATH=dv/model python3 -m tcemodel.selftest
   PYTHONPATH=dv/model python3 -m tcemodel.gen --case dv/tests/cases/basic_4x4_n64.json --out build/cases/basic_4x4_n64
   PYTHONPATH=dv/model python3 -m tcemodel.nmse
   PYTHONPATH=dv/model python3 -m tcemodel.nmse --channels 200 --n512

The self-test compares the transform with ``numpy.fft`` for every N, both
directions and several halving counts. Its error is at most 16 output LSB at
the peak and 2 LSB rms, where the peak is set by the small bias of rounding
halves up in the halving stages. It also checks the despreading coefficients
of every cover, symbol count and stream count against the pseudo-inverse
property. The accuracy tables use one link with one symbol, the standard tone
map, three iterations and the reset values of BETA and LONG_RATIO.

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
reported with its worst point and does not fail the
command. The command fails when a run cannot complete, which covers a failed
build, a wall-clock time-out, the testbench watchdog and a dump that is
missing, cut short or malformed.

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
     - 20 channels per point (two packets), a smoke run of about three minutes
       on two cores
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

Results
~~~~~~~

These figures were measured by ``make accept`` with the defaults above (98
runs, 208 channels per point), with the signal-level floor of the excision
threshold in place.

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
     - met, 6,215 of 6,240 links agree (99.6%)
     - 97.1% at N = 512, 5 taps, 30 dB
   * - Interference
     - 1 dB
     - missed at 2 of 56 points
     - +1.12 dB at N = 64, 0 dB, four interferer tones
   * - Bit-exactness
     - every beat
     - every packet of the 98 runs matches the model
     -

The interference figure is a known issue. The other point above the limit is
N = 512 at 10 dB with four tones (+1.02 dB, where the double-precision model
gives +0.65 dB). At N = 64 and 0 dB the double-precision model degrades by the
same +1.12 dB, so that loss comes from the algorithm at the reset ``BETA``.
Four interferer tones inflate sigma2 in the first iteration, which is the
limit on ``BETA`` that the review table describes. The clean runs at N = 512
excise about one tone per link at 0 to 10 dB and none from 25 dB on.

Coverage
--------

``make coverage`` measures how much of the RTL the tests reach. It builds the
three top-level testbench builds and the unit testbenches again with
Verilator line and user coverage, in ``build/cover``, and runs every test that
``make test`` runs. Each run writes its own coverage file. The files are
merged with ``verilator_coverage`` and the figures are taken from ``rtl/``
alone, so testbench code never counts.

We report two figures per module. A line is a source line that holds a
Verilator coverage point, and it counts as reached when any block or branch
point on it was reached (the lines come from the lcov export of
``verilator_coverage``). A branch is one arm of an ``if`` or of a ``?:``.
Verilator counts ``case`` items and ``else if`` arms as line points, so they
show in the line figure. It puts no point on a continuous assignment, so
lines written as ``assign`` fall outside both figures.

Only passing runs count. A failing run ends at ``$fatal`` before Verilator
writes its file, and a failing run of a ``known_issue`` case is listed as not
counted. The target fails when lines or branches are below 90% after the
exclusions, when a cover point is not hit, when a test run fails, when a
passing run left no coverage file, or when an exclusion no longer matches its
source line or any point.

.. code-block:: sh

   make coverage

From an empty build folder it takes about two and a half minutes on two
cores. The report lands in ``build/cover/report``: the merged data, the
annotated sources and ``missed.txt``, the list of points that were not
reached.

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
       written as assignments, the default build's cases and ``tb_xform``
       reached every one of these branches.
   * - ``recip_entry()`` and ``recip_table()`` in ``tce_refill_interp``
     - Constant functions run at elaboration and never in simulation.

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements in
``dv/tb/tce_tb_cover.sv``, bound into ``tce_top`` in the coverage builds
only. They watch the ports, the bank states and the abort causes.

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
       that frees a bank, both banks held by the output, an output stall, a
       gap between input beats
   * - Output packets
     - each N, both CP lengths, each Nrx, Nss, Nsym and Niter, a non-zero
       ``PRECURSOR``, ``LMIN`` above 1, saturated and erased samples, a map
       with no used tone
   * - Link records
     - NOISE_ONLY, LONG, EXCESS, NO_TONES and an excised tone
   * - Registers
     - PSLVERR on a read and on a write, a write and an apply during a
       packet, ``o_irq``
   * - Reset
     - a reset with a bank busy and with a bank draining, a beat and an APB
       access completing at the second edge after reset

Three cases exist for coverage. ``release_start`` sweeps the gap between a
held packet's release and the next start of packet until they meet on one
edge. ``excise_every_tone`` lets excision remove every known tone of some
links of a packet, and ``floor_sweep`` walks the ``SIGMA2_FLOOR`` exponent
until it equals the link level's exponent.

Results
~~~~~~~

These figures were measured by ``make coverage``. The ``latency_excision``
run is a known issue, so its data is not counted.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Result
   * - Lines
     - 90%
     - 2,604 of 2,605 (99.9%)
   * - Branches
     - 90%
     - 765 of 772 (99.0%)
   * - Cover points
     - all
     - 57 of 57

Reading the RTL, we believe the points below cannot be reached by any
stimulus. They stay in the figures.

.. list-table::
   :header-rows: 1

   * - Point
     - Why it is not reached
   * - Counter saturation in ``tce_csr`` (``sat_add``)
     - It takes 2^32 events.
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

``make formal`` runs every ``formal/*.sby`` file with SymbiYosys, one after
another, and stops at the first one that does not pass. A proof that ends
undecided fails like a counterexample. Every proof here is unbounded. The
``abc pdr`` proofs hold in every reachable state, and the ``smtbmc`` proofs
are by k-induction, whose depth (3 or 6) is the length of the induction
window and not a limit on the cycles covered. Each harness resets the design
in its first cycle and lets reset come back at any later cycle. Yosys reads
immediate assertions only, so each property is written in its harness as an
assertion over counters and flags, and the same property runs as concurrent
SVA in every top-level simulation (see below).

The units are proved against the bank state machine itself. The ingest and
output harnesses instantiate ``tce_mem_banks`` next to the unit and drive the
other transitions from free inputs, restricted to the pulses that the bank
proof allows. The bank proof in turn assumes that each unit sends only those
pulses and finishes its stage in bounded time. The table shows where each of
those assumptions is proved.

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

Ingest
~~~~~~

The harness keeps its own view of the input packet, written from the checks
in the interface specification: the expected tone index and symbol, and the
idle count. The packet ends in that view at the cycle after the handshake of
its last beat, of the first beat that fails a check, or of a start of packet
that truncates it, or at the cycle in which the idle count reaches
``IDLE_LIMIT``. A start of packet whose own first beat fails ends its packet
at once. The proof runs ``abc pdr`` twice, with two banks
(``tce_ingest``) and with one (``tce_ingest_one_bank``). Every configuration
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
split into six runs, all by k-induction with Yices. Three prove lemmas about
the unit's own state. The place, walker and data runs assume the pipeline
lemmas, and the order and stream runs assume all three, so no run relies on
its own result. The lemmas read registers only, so they are proved and assumed in
every cycle after the first reset.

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
   * - ``tce_out_data``
     - depth 6
     - Every data beat carries, for each of its four link positions, the
       sample that the estimate memory returned for its own tone, beat and
       link, and zero in the positions at or above Nrx * Nss. The memory is
       modelled so that each macro and lane returns a value naming its
       address, lane and macro, and every link has exponent 0 and output
       scale 0, so each sample leaves unchanged. The shift, rounding and
       saturation themselves are left to the scoreboard.

Together these give the drain bound. A packet has P = 6 + U * B beats for U
used tones, so with TREADY high at least once in every 4 cycles its TLAST
handshake comes at most 7 + 4 * P cycles after the drain start, and the bank
is FREE at the next edge. At N = 64 that is at most 1,055 cycles. With TREADY
always high, a packet leaves at one beat per cycle after its first beat.

Planted faults in copies of ``tce_out`` check that these runs can fail: a
credit limit one too high, a FIFO read pointer that also moves on a stall, a
walker that repeats a tone in place of the next, TLAST one tone early, a
tone select one stage late, an estimate address one stage late, and link
controls taken from the wrong beat. Each left one of the six runs unproved
(the lemma, walker, order or data run), so ``make formal`` would fail on
each. With ``CLOSE_MAX`` set to 6, the ``tce_ingest`` proof fails with a
counterexample.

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

.. list-table::
   :header-rows: 1

   * - Unit
     - Contract, checked as SVA in every top-level case and in the unit's own testbench
     - Figure
   * - ``tce_refill``
     - a job offered on either channel is accepted within
     - 6 N/8 + 64 cycles
   * - ``tce_refill``
     - blocks start in acceptance order, each after at most this many idle
       feed cycles
     - 3 N/8 + 48 cycles
   * - ``tce_refill``
     - excision results in order, each within this many cycles of its
       acceptance or the previous result
     - 6 N/8 + 64 cycles
   * - ``tce_xform``
     - whole blocks in order, the first word after the last input word and
       within this many cycles of the first
     - 2 N/8 + 32 cycles
   * - ``tce_tapdet``
     - one decision per inverse block, after its last word
     - exactly 8 cycles
   * - ``tce_tapdet``
     - one noise result per inverse block, in order, within this many cycles
       of its last word or the previous result
     - 32 cycles
   * - ``tce_tapdet``
     - the antenna step answered within
     - 16 cycles

``tce_seq`` proves by k-induction (depth 3) that a QUEUED bank enters PROCESS
within 4 cycles when none is processing, that its start and done pulses are
legal for the bank state machine, that it never goes 32 cycles without an
open request, and that a link gets at most 8 Niter - 2 answers. Hand-written
lemmas tie each link record to its open requests. ``tce_seq_bound`` assumes
those results and proves by k-induction (depth 2) that PROCESS ends within
(links * (8 Niter - 2) + 2) * W cycles. That is 1,240 cycles at 1x1 with one
iteration, 2,480 with two, 4,030 at 2x2 with one and 8,990 with two. In
general W = max(6 N/8 + 64, 5 N/8 + 82) + LINKS + 17, which gives 481 at N =
512.

The proof covers N = 64, 1x1 and 2x2, one or two iterations, BETA zero or
not, antennas with and without known tones, and passes that remove every
tone. Ingest claims, aborts and queues the other bank freely, which includes
an abort between two training symbols while a bank processes, and the output
drains at will. It leaves out other sizes, more than four links, three or
four iterations, the one-bank build, the contents of jobs and results, and
the inside of refill, the engine and tapdet, whose contracts are checked in
simulation only. The window rule is argued from those contracts, and
``a_answer_window`` in ``tce_seq`` checks it in every case. The bank proof
keeps its own abstract bounds (8 cycles for ingest and processing), because
a counter that reaches the proved figure of 8,990 cycles does not converge
under ``abc pdr``. The chain from the unit bounds to the bank bound is
therefore argued, not one proof.

In simulation, ``dv/tb/tce_tb_progress.sv`` checks in every top-level case
that a claimed bank reaches FREE or READY, a PROCESS bank READY, and a READY
bank FREE, within bounds computed from the packet's configuration, with the
PROCESS bound given by the formula above. An INGEST bank counts a cycle only
when a beat is accepted, when ``IDLE_LIMIT`` is not zero, or after the
packet's TLAST, and READY and DRAIN count only cycles with the sink ready. A
source or sink that stops therefore never fires the check, and it is armed
in every case. Its bounds are loose (170,274 cycles at 4x4, N = 512 and three
iterations), so it finds hangs, not slowness.

Results
~~~~~~~

These times were measured by ``make formal``, which runs the proofs one at a
time and took 3 minutes 23 seconds in all on a machine shared with other
jobs. The ``abc pdr`` times vary with the load, and ``tce_ingest`` has taken
up to 90 s.

.. list-table::
   :header-rows: 1

   * - Proof
     - Engine
     - Result
     - Time
   * - ``tce_mem_banks``
     - abc pdr
     - pass
     - 4 s
   * - ``tce_ingest``
     - abc pdr
     - pass
     - 53 s
   * - ``tce_ingest_one_bank``
     - abc pdr
     - pass
     - 32 s
   * - ``tce_out_lemmas``
     - k-induction, depth 6
     - pass
     - 4 s
   * - ``tce_out_place``
     - k-induction, depth 6
     - pass
     - 4 s
   * - ``tce_out_walker``
     - k-induction, depth 3
     - pass
     - 8 s
   * - ``tce_out_order``
     - k-induction, depth 3
     - pass
     - 5 s
   * - ``tce_out_stream``
     - k-induction, depth 6
     - pass
     - 7 s
   * - ``tce_out_data``
     - k-induction, depth 6
     - pass
     - 6 s
   * - ``tce_seq``
     - k-induction, depth 3
     - pass
     - 29 s
   * - ``tce_seq_bound``
     - k-induction, depth 2
     - pass
     - 34 s

Properties in simulation
~~~~~~~~~~~~~~~~~~~~~~~~

The same properties run as concurrent SVA in ``dv/tb/tce_tb_sva.sv``, bound
into ``tce_top`` in every top-level case of every build, and each failure
counts in the closing line. They watch the ports and the bank signals inside
``tce_top``, and they use the same bounds as the proofs.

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
