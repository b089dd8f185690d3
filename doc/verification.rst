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

The interferer is 20 dB above the signal power per receive tone, on used
tones drawn per packet, with a random phase on each symbol and antenna. At a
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
