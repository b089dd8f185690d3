Design review
=============

The plan was reviewed against the requirements before design work started, by
working concrete cases through it. A second reading of the plan added six
cases, the model and acceptance runs added three more, and a reading of the
sequencer one. The jammed-tone detector was reviewed as a change of the
architecture before it was built, and a reading before release checked how the
block was signed off. The tap decision beyond the prefix was changed after
release runs on the model, and the changed rules were reviewed before the RTL
followed them. Its floor, noise test and excess test were changed once more
after further model runs, and the present rules were reviewed again. Each row
gives the failing case, its severity, the fix (or the reason for none) and the
test or run that covers it. Test names are case files in ``dv/tests/cases``
run by ``make test``, the unit testbenches ``tb_xform`` and ``tb_tapdet``, or
the named make target. A figure in a failing case was worked out by the
reviewers on the plan, or measured on the model or the RTL of its time, and no
make target repeats it unless the row names one.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A sample at -2048 rotated by -1 or by plus or minus j becomes +2048,
       which wraps in 12 bits and swamps the noise region.
     - high
     - Raw planes keep 13-bit rotated I and Q.
     - ``corner_all_saturated``
   * - R2
     - N = 64, Lmin = 6, a 5-tap channel at 10 dB hits at i = 4, so L is
       below Lmin.
     - high
     - L = max(hit, Lmin) with no flag.
     - assertion in tce_tapdet, ``tb_tapdet``, ``scale_floor_lmin``
   * - R3
     - Four interferer tones at +20 dB inflate sigma2 in iteration 1, and an
       excised tone refilled from H_W brings the interferer back.
     - high
     - An excised tone is interpolated between known tones and the threshold
       uses max(sigma2, floor). The specification states the limit on BETA.
     - ``interferers``, ``interferers_no_excision``, ``make model``, and
       ``detect_gamma_zero``, where the interferers reach the excision passes
       with the detector off
   * - R4
     - Nsym = 3 with two or three streams has no orthogonal cover, so the
       plain 1/Nsym despreading leaks streams into each other.
     - high
     - Superseded by S6: full-rank covers are despread with their
       least-squares inverse, and rank-deficient ones abort with STREAMS.
     - ``streams_nsym3``, ``abort_streams``
   * - R5
     - The plan's targets had drifted from the acceptance figures and named a
       C++ model.
     - high
     - The targets are the requirements' figures, and the model is Python
       with bit-accurate and double-precision modes.
     - ``make model``, ``latency_n64``, ``latency_n512``
   * - R6
     - A start of packet that truncates its predecessor while the other bank
       drains found no FREE bank and was dropped.
     - high
     - Recovery takes no cycles, and a truncating start of packet re-claims
       the bank it frees.
     - ``corner_abort_while_draining``, ``abort_truncated_sop``
   * - R7
     - Every tone of one antenna erased gives K = 0, an interpolation with no
       anchor and a divide by zero.
     - medium
     - K = 0 gives a zero response, Lmin, NO_TONES and the largest variance.
     - ``erased_antenna``
   * - R8
     - Noise-only input always chose EXCESS, because Omega holds more taps
       than the prefix.
     - high
     - The decision tests no hit before Snoise > Sin.
     - ``noise_only``, ``long_channel``, ``tb_tapdet``
   * - R9
     - The bank was marked complete while raw words were still queued, so
       the first LS read met a write on the same macro.
     - high
     - The bank is QUEUED only after the last raw word and its record are
       written.
     - port assertions in tce_mem on every top-level case
   * - R10
     - A start of packet in the middle of a fifty-write update committed a
       new N with half of the old tables.
     - medium
     - Commit only what an apply has snapshot (see S4).
     - ``corner_tone_map_change``, ``writes_during_packet``
   * - R11
     - The cell budget could not hold fifteen complex multipliers, their
       tables and the engine buffers, and small buffers became flops.
     - medium
     - No cell budget. Engine buffers deeper than eight entries are register
       file macros, and layout runs unit by unit.
     - ``make synth``
   * - R12
     - A 34-cycle divider on each of eight links in flight missed the 1,280
       cycle target at N = 64.
     - medium
     - The divider takes 10 cycles a request, and requests queue.
     - ``latency_n64``
   * - R13
     - A scan pass over the slot did not fit the 128-cycle link loop at
       N = 64.
     - medium
     - tce_tapdet works on the inverse output stream, which starts at tap CP.
     - ``latency_n64``
   * - R14
     - The run of unknown tones through DC needs the last known tone, which
       the feed would read last.
     - low
     - Ingest records the last known tone and the feed reads it first.
     - every iteration-1 packet with a null DC tone, for example
       ``basic_4x4_n64``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - One apply, then packet 1 in bank 0 and packet 2 in bank 1. Nothing was
       committed into bank 1, so packet 2 ran on stale values.
     - high
     - Every start of packet copies the active set into its bank.
     - ``interferers``, ``random_stalls`` and every case with one
       configuration and several packets
   * - S2
     - After iteration 2 excises an interferer tone, null tones still take
       the H_W that carries its leakage.
     - high
     - An iteration whose pass excises interpolates every unknown tone from
       the known tones.
     - ``interferers``, ``detect_gamma_zero``, ``make model``
   * - S3
     - A tap beyond the prefix (N = 64, powers 1.0, 0.2 and 0.25 at taps 0,
       10 and 20) gave a short window with no flag.
     - high
     - The tests beyond the prefix flag LONG with L = CP (rules 2 and 3 of
       the decision, D1 and D3 below). Tap 20 lies in the head, so the head
       test catches it.
     - ``long_channel``, ``tb_tapdet``, ``make model MODEL_ARGS=--long``
   * - S4
     - Writes made after an apply but before the next start of packet
       reached that packet half finished.
     - high
     - Apply snapshots the shadow registers into the active set, and a start
       of packet takes only the active set.
     - ``corner_tone_map_change``, ``writes_during_packet``
   * - S5
     - Interferers on tones 62, 63, 1 and 2 at N = 64. The streaming feed
       could not know that tone 61 is the last known tone before the wrap.
     - high
     - The excision pass runs before the inverse feed and records the last
       surviving known tone.
     - ``detect_gamma_zero`` (tones 1, 2, 45 and 63, detector off). In
       ``interferers`` (tones 1, 2, 30 and 63) the detector flags these tones
       before any excision pass.
   * - S6
     - Nsym = 3 with two or three streams was always aborted, though a
       full-rank cover can be inverted with shifts.
     - medium
     - Despreading with the least-squares inverse, coefficients 0, 1/4 and
       1/2, and the matching noise factor.
     - ``streams_nsym3``

Model runs
----------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - Three or four interferer tones at +20 dB and 30 dB SNR, three
       iterations. Iteration 2 excises only the strongest tones because
       sigma2 is inflated by the tones' own leakage, iteration 3 excises the
       rest and restarts from an interpolated spectrum, so the last estimate
       had one refinement and was 22 dB worse than without the interferer.
     - high
     - Fixed by the jammed-tone detector ("Detection before the first
       iteration" below). The earlier fix
       (more iterations after an excising pass) was withdrawn by Q1. With
       exactly Niter iterations the model was run with each candidate rule
       at 48 channels per point, in code that is not in the repository: a
       second sweep that takes the excised tones' leakage out
       of sigma2 (23 of 56 points above 1 dB at 208 channels, worst +13.0
       dB, against 28 and +16.9 dB with excision alone in ``make accept``
       on the RTL of that time), a ceiling at the signal level
       (+21.4 dB, and false excisions on clean channels rise twentyfold), a
       sorted top four (as the second sweep), filling new excisions from
       H_W instead of restarting (+19 to +27 dB), and no pass in the last
       iteration (+28.5 dB). Even a perfect first pass misses (+2.7 dB),
       because the restart costs a refinement. Only tones known to be bad
       before iteration 1 come close (1 of 56 points above 1 dB). The
       second sweep was not built, because its extra read of up to N/8
       cycles per pass would take the worst N = 64 latency from 1,149 to
       about 1,277 cycles against 1,280 by the plan's arithmetic. A
       received-power test before iteration 1 does meet the figure in a
       model run of the same kind: a tone whose power
       summed over the symbols exceeds 12 times the antenna's mean, with
       the mean taken again without the tones above 4 times it, is treated
       as erased. At 208 channels per point every point is within 1 dB
       (worst +0.77 dB), every interferer tone is found and no clean tone
       is flagged, at 4x4 only. Its review (D1 to D7 below) found clean
       tones flagged with one stream and faded interferers missed. It needs
       a new register field, a per-antenna power sum in ingest and two scans
       through the least-squares port at the start of processing (about 76
       cycles at N = 64 in the plan), so it was reviewed as a change of the
       architecture before it was built.
     - ``make accept``, ``interferers``
   * - M2
     - Clean channels at 30 dB and 512 tones. sigma2 falls below the
       estimate's own error near the band edges, so about one good tone per
       link was excised (``make accept`` before the floor was added), and
       with four symbols a weak interferer residual near the signal power
       was neither excised nor negligible.
     - medium
     - The excision threshold also has a floor at the link's signal level,
       Sin / 16 per tone. Sin / 4 was tried first and left the weak
       residuals in.
     - ``make accept``, ``make model``, ``tb_tapdet``
   * - M3
     - With excision at the reset BETA, a false excision at low SNR extends
       a link by two iterations, and the N = 64 latency at 4x4 with four
       symbols and three iterations reached 1,346 cycles in
       ``latency_excision`` before the fix.
     - medium
     - Fixed by Q1. Every link runs exactly Niter iterations, so a false
       excision costs at most the pass's own read. The ten channels of
       ``latency_excision`` took 1,039 to 1,072 cycles in ``make test`` before
       the jammed-tone detector was built, and take 1,125 to 1,158 with it at
       the reset ``GAMMA`` and the present tap decision.
     - ``latency_excision``, ``latency_worst_n64``, ``latency_worst_n512``,
       ``latency_n64``

Sequencer reading
-----------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q1
     - The extension after an excising pass made the run length depend on
       the data. A packet whose links all excise in iterations 2 and 4 runs
       six iterations on 16 links, by the reading's estimate about 1,900
       cycles at N = 64 and well past 9,000 at N = 512, and the detector's
       schedule could no longer rely on the programmed Niter.
     - high
     - Every link runs exactly Niter iterations, in the sequencer, the model
       and the specification. The worst cases found take 1,149 cycles at N
       = 64 and 6,949 at N = 512, with every link excising in both passes or
       a mixed pattern, and noise-only packets, all with ``GAMMA`` = 0. With
       the jammed-tone detector at the reset ``GAMMA`` the worst cases found
       take 1,196 and 7,495 cycles.
     - ``latency_worst_n64``, ``latency_worst_n512``,
       ``latency_worst_detect_n64``, ``latency_worst_detect_n512``,
       ``latency_worst_no_excision``, ``latency_excision``

Detection before the first iteration
------------------------------------

The received-power test of M1 was written up as a change to the interface
specification, with its hardware plan, and reviewed before any RTL by working
cases through the proposal with only the requirements and the interface
specification at hand. The first review found the faults D1 to D7, and the
rule and the plan were changed. The changed version was reviewed again in the
same way, with the model run on worked cases, and that review found E1 to E9
(second table). The detector was then built as changed for both. The first
review's runs and sketches used the proposed rule, which the model no longer
holds, so no make target repeats their figures. Where a row or paragraph below
names a make target, the figure beside it is the one that target gives.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - The scans read the known bits through the least-squares port, which
       masks them with the flag file once processing starts, so each scan
       sees the previous packet's flags. With a steady interferer on tones 5
       to 8 at N = 64, every second packet keeps the jammed tones, and a
       packet after one that flagged tone 63 interpolates DC from the wrong
       tone. After reset the flag file holds unknown values.
     - high
     - The scans read the known bits unmasked, and the mask is enabled when
       detection is done, with an assertion that it is off during a scan.
     - ``detect_back_to_back`` (three back-to-back jammed packets, a
       clean packet after one that flagged tone 63, a jammed first packet
       after reset from random flop state)
   * - D2
     - A clean channel whose power gathers in part of the band is flagged at
       its peak, because censoring takes the peak out of the mean. With one
       stream, no noise and eight equal taps of 100 at N = 64, tones 1 to 3
       and 61 to 63 exceed 12 times the censored mean and are interpolated
       away (MSE from -42 dB to -0.2 dB in a double-precision sketch). In the
       reviewers' runs on one-stream Rayleigh channels at N = 512 and 30 dB, 9
       of 6,000 links lost clean tones. The model study covered four streams
       only.
     - high
     - A rule that a channel within the prefix cannot trigger, for example
       comparing a candidate run with the tones on both sides of it, shown
       on one and two streams and on equal-tap channels.
     - ``make model MODEL_ARGS=--detector`` (clean tones flagged at Nss =
       1, 2 and 4), the model self-test (second example), and
       ``detect_equal_taps``
   * - D3
     - An interferer 20 dB above the signal on average but faded per
       antenna is found on only 84% (N = 64) to 90% (N = 512) of its antenna
       tones in the reviewers' runs, which by the proposal's own figures
       costs more than 1 dB.
     - medium
     - State the interferer model of the acceptance runs, and flag a tone
       on every antenna when any antenna flags it (1,200 of 1,200 found at
       N = 64 in the review's runs). K and the last known tone are then
       counted after every antenna is scanned.
     - ``make accept ACCEPT_ARGS=--faded``, and ``detect_2x2_n128``,
       ``detect_wrap_n512`` and ``detect_back_to_back`` for interferers on
       some antennas only
   * - D4
     - Bits 31:24 of ``CFG2`` are reserved today, so software that writes
       ``CFG2`` for ``BETA`` alone would set the new ``GAMMA`` field to 0
       and turn the detector off without knowing, and ``VERSION`` would not
       tell it that the field exists.
     - medium
     - A new ``VERSION``, and a disable bit whose zero keeps the detector on
       or a rule that every ``CFG2`` write carries ``GAMMA``. As built,
       ``GAMMA`` is in a register of its own, ``CFG3``, whose reset value
       keeps the detector on. The detector and ``CFG3`` are part of the
       first release, so ``VERSION`` reads 0x00010000 (1.0).
     - ``registers_reset_values``, ``detect_registers`` and
       ``detect_legacy_cfg2``
   * - D5
     - An antenna that is nearly silent (one sample of 1 on 12 tones, every
       other sample 0) censors all 12 tones, leaves a kept mean of 0 and
       flags all 12, and reports a noise variance of 0.
     - low
     - Flag nothing when the kept mean is 0.
     - the model self-test and ``detect_corners``
   * - D6
     - The proposal says that NO_TONES comes from erasures alone, but the
       excision pass can also take K to 0.
     - low
     - Corrected in the text of the proposal.
     - ``excise_every_tone`` (excision) and
       ``detect_flags_empty_antenna`` (flags)
   * - D7
     - The proposal's flag counts are 1/16 of the runs it describes, and its
       noise-only false-flag rate at one symbol leaves out the censoring
       (1.5e-5 per tone, not 6.1e-6).
     - low
     - The counts were right, because a point's 208 channels are the 16
       links of 13 packets, which have 52 receive antennas. The proposal now
       says what each count covers. The one-symbol rate is corrected.
     - ``make accept ACCEPT_ARGS=--model`` (detector census per point) and
       ``make model MODEL_ARGS=--detector``

Four adjacent interferer tones at a fixed +20 dB on every antenna, at 0, 10
and 30 dB and N = 64 and 512, were all flagged with no clean tone flagged
(interferer table of ``make model MODEL_ARGS=--detector``). Interferers at
DC and at the band edges, including a flagged run that wraps through k = 0,
were handled as specified once D1 is fixed. A noise-only antenna with two or
four symbols flagged no tone (noise-alone table of ``make model
MODEL_ARGS=--weak-antenna``), the detector cannot take K
to zero with a threshold of at least 1, erasures on the same or other tones
gave the specified result, every sum fits its width at the largest inputs,
and the cycle cost recomputes as the proposal gives it. Its scans added to the
worst cases found without the detector give 1,149 + 76 = 1,225 of 1,280
cycles at N = 64 and 6,949 + 524 = 7,473 of 9,000 at N = 512.

A revised rule answers D1 to D6 in the model. A tone is raised on an antenna
only when it also exceeds the threshold against the mean of its kept
neighbours 4 to 7 tones away on either side, and a tone raised on any antenna
is flagged on every antenna. In the model's acceptance points it meets the
interference figure at all 56 points with a fixed and with a per-antenna
faded interferer (worst +0.77 dB, ``make accept`` and ``make accept
ACCEPT_ARGS="--model --faded --interference-only"``), and flags no clean
tone with one, two or four streams at four symbols (``make model
MODEL_ARGS=--detector``). Clean channels of 12 or more equal taps at N =
64 are still flagged at a few tones of their main lobe. The revised rule
costs 88 cycles at N = 64 in the plan (1,149 + 88 = 1,237 of 1,280 in the
worst case), and 86 cycles as built (``latency_worst_detect_n64``).

The second review worked the revised rule, the model and the plan. Its
rows follow.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - The plan cleared the LS mask only when the scans start, and the scans
       are skipped at ``GAMMA`` = 0. A packet at ``GAMMA`` = 0 after one that
       flagged tones 5 to 8 would find those tones unknown at the LS port
       while its links start from the ingest record's K.
     - high
     - The mask is cleared by reset and at every start of processing, and
       set only by the done pulse of the scans.
     - ``detect_back_to_back`` (``GAMMA`` changed between packets),
       ``a_mask_clear_on_scan`` and ``a_flag_read_in_range`` in
       ``tce_ingest_detect``
   * - E2
     - The per-bank flag counts were written only by the scans, so a
       ``GAMMA`` = 0 packet on a bank that flagged three tones before would
       report 3 in header beat 1.
     - high
     - The sequencer clears the bank's counts when it enters PROCESS and
       loads them at the done pulse.
     - ``detect_back_to_back``, ``detect_gamma_zero``, ``a_flag_count`` in
       ``tce_seq``
   * - E3
     - An interferer at a band edge costs more than 1 dB even when every
       jammed tone is flagged. Tones 23 to 26 at N = 64, 4x4 and 30 dB cost
       +6.93 dB, and erasing the same tones with no interferer costs
       +6.92 dB (the review's own model run, on other channels, gave +6.79
       and +6.90 dB, which no make target repeats). The cost passes 1 dB from
       15 dB SNR at N = 64, and at N = 512 (tones 205 to 208) from 25 dB,
       with +1.46 dB at 30 dB. The
       loss is that of estimating unknown tones at the edge of the used
       band, not of the detector. The acceptance points draw the interferer
       tones at random.
     - medium
     - Not fixed. The verification plan states how the acceptance runs
       place the tones, and the band-edge case is a known issue whose
       remedy lies in the estimate of edge tones.
     - ``make accept ACCEPT_ARGS=--edge`` on the RTL, and with ``--model``
       on the model alone (known issue, outside the acceptance points)
   * - E4
     - A clean channel that fits the prefix can still lose its estimate: 12
       or 16 equal in-phase taps at N = 64, 1x1, 30 dB flag two or four
       tones of the main lobe, and the NMSE goes from about -33.5 dB to
       about 0 dB.
     - medium
     - Not fixed. The specification's limits give the cost and name
       ``GAMMA`` = 0 as the way to avoid it, and it is a known issue.
     - ``detect_equal_taps`` (16 taps, four flagged), and the equal-tap
       table of ``make model MODEL_ARGS=--detector`` for the NMSE (-33.6 and
       -33.8 dB at ``GAMMA`` = 0, -0.1 and -0.2 dB at 12)
   * - E5
     - An antenna that carries almost nothing (noise at 0.25 LSB rms in I
       and in Q, four symbols) raises tones on 5.3% of such antennas at N =
       64 and 13.4% at N = 512, and the shared flags take those tones from
       the other antennas too. The rate peaks sharply near that level. At
       0.24 LSB it is 6.1% and 27.4%, and at 0.2 LSB or below and 0.5 LSB
       or above no tone is raised.
     - low
     - Not fixed, a known issue. A floor on the censored mean (for example
       ``Pkept >= Nsym * Nkept``) was proposed and not tried.
     - ``make model MODEL_ARGS="--weak-antenna --channels 2000"`` (known
       issue), and ``detect_weak_antenna`` and
       ``detect_weak_antenna_one_bank``, in which an antenna at 0.25 LSB rms
       raises a tone that every antenna loses. The nearly silent antenna of
       ``detect_corners`` is that of D5, which raises nothing.
   * - E6
     - A tone with no kept neighbour 4 to 7 tones away is never raised, so a
       map that uses every eighth tone turns the detector off, and an
       erased neighbour can hide a jammed tone.
     - low
     - Not fixed, stated in the specification's limits and left to the
       excision pass.
     - ``detect_corners`` (one used tone)
   * - E7
     - The one-symbol false-flag rate was given as 1.5e-5 per tone. The
       review's own run of noise alone gave 2.4e-5 at N = 64 and 1.1e-5 at
       N = 512.
     - low
     - The rate is given per N. Measured again, one symbol raises 4.1e-5 of
       the antenna tones at N = 64 (17 of 416,000) and 9.0e-6 at N = 512,
       and because a raised tone is flagged on every antenna, four times as
       many antenna tones are flagged.
     - ``make model MODEL_ARGS="--weak-antenna --channels 2000"`` (noise
       alone table)
   * - E8
     - The plan did not say that the first two window shifts of an antenna
       test nothing, so a test could read stale window entries.
     - low
     - Tests start at each antenna's third word of the second scan.
     - ``detect_back_to_back`` (first packet from random flop state),
       ``a_known_after_scan`` in ``tce_ingest_detect``
   * - E9
     - A start of packet that truncates a packet and claims its bank again
       could let the old beat's power land in the new packet's Psum if the
       squares sat after the record stage.
     - low
     - The sums are updated from the record stage with the same kill as the
       rest of the record.
     - ``detect_random``, ``truncate_one_bank``

Reading before release
----------------------

A reading of the RTL, testbench, constraints and tables that had landed
since the last review found three faults in how the block was signed off,
not in what it computes.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - The first layout run of ``tce_mem`` ended with hold at -1,088.2 ps
       (WC) on 5,951 paths from input ports to the slot and excision
       macros, and hold repair stopped after 10,014 buffers. The clock
       reports of that placement show two faults. Every register of the
       tree sat 600 to 910 ps after the clock source at BC while the port
       delays were counted from the source, and the macro clock pins,
       packed against the die edge in channels of 4 um, were reached up to
       515 ps after the earliest register, enough to fail hold by 200 ps on
       a path from the unit's own register to a macro.
     - high
     - Port delays are counted from the clock arrival at the unit's own
       sinks once the tree is built (inputs from the earliest, outputs from
       the latest), with the 5% and 30% figures kept. Macros are spaced by
       8 um halos with only 2 um closed to standard cells, so the clock
       buffers of the RAM pins sit in the channels. Both hold for every
       layout run. The second attempt routed clean, with hold at +12.6 ps
       at BC after 900 hold buffers.
     - ``make pnr UNIT=tce_mem``
   * - P2
     - Each layout run lets the logic on its side of a port take 70% of
       the period, so a path between two units could need 140% and the
       unit runs did not add up to a timed block. The path from the active
       configuration of ``tce_ingest`` through ``tce_ingest_cover`` to the
       cause counters of ``tce_csr`` runs through logic on both sides.
     - medium
     - ``make boundary`` splits the worst path through every net between
       two units of the whole-block netlist at the unit pins and fails
       when both halves exceed 625 ps (30% of the period less a tenth for
       the wire). No pair fails on the current RTL, so no register was
       added. The closest are ``o_pkt_done`` into ``tce_csr`` (989.3 and
       618.4 ps) and the cause outputs of ``tce_ingest`` (up to 803.0 and
       596.9 ps).
     - ``make boundary``
   * - P3
     - The mutant table was drawn before the jammed-tone detector, the
       DETECT state, the noise credit, the power sums and ``CFG3.GAMMA``
       existed, so about a fifth of the block's cells had no planted fault.
     - medium
     - Twenty rows were drawn from those lines only, twelve over all of
       them and eight per file for the sequencer, the neighbour test and
       the power sums, which the first draw missed. Eighteen are killed by
       named cases. M32 and M36 change only writes that the second scan
       never reads, and both stay in the table as waived survivors because
       their eqy proofs did not close.
     - ``make mutants``

Decision beyond the prefix
--------------------------

Two faults of the decision rules were found by running whole packets through
the model and the RTL, which agreed beat for beat. The rules were then changed
(the tail, echo and head tests of "Tap statistics and decision" in the
interface specification), and the changed rules were reviewed by working the rows
below through the model at every size, prefix and precursor window. Rows D1
and D2 are the faults, D3 to D5 the review's findings on the first version
of the change, and D6 to D9 weaknesses that the change leaves as they were.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - N = 64, CP = 16, 4x4, every link a Rayleigh channel of 24 equal taps,
       so a third of its power lies past the prefix. Only 8 or 9 of 16 links
       were flagged, 3 or 4 of them at L = CP, and the rest reported L = 7
       to 9 as clean short channels. The largest tap past the prefix is one
       of the channel's own, so no E3 beats 3 Emax at the prefix edge, and
       the echo test fired only for one dominant tap.
     - high
     - A head test compares the mean tap power of [CP, 2 CP) with the rest
       of the inner region and clamps with LONG.
     - ``long_channel_dense``, ``tb_tapdet``, ``make model
       MODEL_ARGS=--long``
   * - D2
     - N = 512, standard tone map, clean 5-tap channels at 30 dB. 27 of 32
       links were LONG at L = 128, because the interpolation across the
       95-tone guard band leaves leakage in taps N - 1 and N - 2, and the
       echo test read it as an echo.
     - high
     - The tests beyond the prefix use the inner region, which leaves out
       the last N/16 taps of the noise region.
     - ``short_channel_guard_band``, ``tb_tapdet``, ``make accept``
   * - D3
     - N = 64, P = CP = 16, a 5-tap channel with an echo at tap 40. The
       inner region holds 28 taps, so the echo test needed the echo to
       carry 86% of Sinner, which the echo's own leakage prevents. 28 of 40
       links came out NOISE_ONLY and 12 unflagged.
     - high
     - The echo test compares the largest tap with the rest of the inner
       region.
     - ``long_channel_precursor``, ``tb_tapdet``
   * - D4
     - A channel that starts 2 to 4 taps early with P = 0, at N = 64 and
       512. Its first taps land in the last N/16 taps, which both tests
       skip, and raise Emax above every E3, so every link fell to
       NOISE_ONLY with L = Lmin, although more of its power lies past the
       prefix than inside it.
     - medium
     - A tail test, first of all rules, clamps with EXCESS when the last
       N/16 taps outweigh the taps inside.
     - ``long_channel_precursor``, ``tb_tapdet``
   * - D5
     - The same channel 4 taps early at N = 64. With the tail test after
       the echo test, 3 of 16 links were LONG, because the leakage of the
       early taps peaks just inside the inner region.
     - low
     - The tail test comes first.
     - ``long_channel_precursor``
   * - D6
     - A channel more than about 2.5 CP long fills the rest of the inner
       region as well as the head. With 40 equal taps at N = 64, CP = 16
       and 10 dB, 21 of 40 links fell to NOISE_ONLY.
     - low
     - Fixed later by the excess test (D10), whose floor now comes from
       the fixed middle and late regions (D24).
     - ``long_channel_far``
   * - D7
     - Noise alone with P = CP. At N = 64, CP = 16, about a quarter of the
       links carry no flag, because the interpolation puts correlated noise
       on the taps next to the precursor window. This was so before the
       change.
     - medium
     - Fixed later by the noise test (D11).
     - ``noise_alone_decision``
   * - D8
     - Tap count against the double-precision model at 40 dB and above
       with P > 0 at N = 512 (5 to 14 of 102 links disagree at 40 to 50
       dB), because the fixed-point floor of the taps sets Emax there. This
       was so before the change and lies outside the acceptance points.
     - low
     - None, listed as a known issue.
     - no test
   * - D9
     - ``LONG_RATIO`` of 1 or 2 flags every link LONG at N = 64 and 512,
       clean or noise.
     - low
     - None. The register text gives the useful range.
     - no test

Noise alone and channels past 2 CP
----------------------------------

Two faults remained after the tests beyond the prefix, again found by whole
packets through the model and the RTL, which agreed beat for beat. The
decision then gained a far region as its noise floor, a noise test and an
excess test before the scan, a tail test that needs twice the power inside,
and a new order (rules 1 to 8 of "Tap statistics and decision" in the
interface specification). The first version was tried on the model over
256 to 512 links per case, and the changed rules were then reviewed by a
reader who had not written them, with the requirements and the
specification alone. Rows D10 and D11 are the faults, D12 to D14 faults of
the first version, D15 and D16 the review's findings that were fixed, and
D17 to D22 weaknesses that the change left. The next section reduces D17
and D22.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D10
     - 4x4 at 10 and 30 dB, every link a Rayleigh channel of equal taps far
       past the prefix: 40 taps at N = 64, CP = 16, 32 at CP = 8, 256 at N
       = 512, CP = 64 on a band map. Only 5 to 14 of 16 links were clamped,
       and most of the rest fell to NOISE_ONLY at Lmin. Once the channel
       runs past 2 CP the rest of the inner region holds channel too, so
       the head test sees no step, and the scan threshold is one of the
       channel's own taps, so there is no hit.
     - high
     - An excess test clamps with EXCESS when the power beyond the prefix
       above the floor reaches half of that above the floor inside. The
       floor was then the far region, the last N/4 taps of the inner region.
       The present rule 5 takes the floor from the middle and late regions
       (D24) and clamps when the inner region is not flat and its power
       above the floor exceeds a quarter of that inside, or when the tail
       holds more than half as much power above the floor as the taps
       inside (D25). These channels are clamped on 99.8% to 100% of the
       links (``make model MODEL_ARGS="--long --channels 400"``).
     - ``long_channel_far``, ``tb_tapdet``, ``make model
       MODEL_ARGS="--long --channels 400"``
   * - D11
     - Noise alone at 200 LSB rms, N = 64 and 512 on the standard maps,
       both prefixes, P = 0 and CP. 2 to 10 of 16 links were unflagged with
       a small L or clamped as EXCESS. The ramps and held values across the
       null bands gather the noise of the edge tones in the taps next to
       tap 0, so the scan has a hit.
     - high
     - Rule 3 gives Lmin with NOISE_ONLY when the taps inside carry at most
       8 times the floor and the inner region and the floor agree. The floor
       was then the far region and now comes from the middle and late
       regions, and rule 3 also needs the first N/16 taps to hold no more
       than the last N/16 plus twice the floor (D23). Noise alone at 200 LSB
       rms falls to NOISE_ONLY on every link at N = 512, both prefixes, P =
       0 and CP, and on at least 398 of 400 links per configuration at N =
       64 (``make model MODEL_ARGS="--long --channels 400"``). With seed 192
       one link of ``noise_alone_decision`` exceeds the allowance of the
       first N/16 taps and ends unflagged, so the case is a known issue.
     - ``noise_alone_decision``, ``tb_tapdet``, ``make model
       MODEL_ARGS="--long --channels 400"``
   * - D12
     - First version, noise test before the echo test. N = 64, P = CP = 16,
       a 5-tap channel with an echo at tap 40, which lay in the far region
       of that version. The echo raised the floor, and 61 of 128 links fell to
       NOISE_ONLY.
     - high
     - The echo test comes before the noise test.
     - ``long_channel_precursor``
   * - D13
     - First version, tail test at the old factor. Noise alone with P = 0
       at N = 64, CP = 8: the ramps put as much power in the tail as in the
       8 taps inside, and 11 of 128 links came out EXCESS.
     - medium
     - The tail test needs twice the power inside.
     - ``noise_alone_decision``, ``tb_tapdet``
   * - D14
     - First version, noise test on the taps inside alone. 40 equal taps
       at N = 64, 10 dB: the leakage of so long a channel raises the far
       region, and 12 of 128 links fell to NOISE_ONLY.
     - medium
     - The noise test also needs the inner region to be flat, with a mean
       tap power no more than 2.5 times that of the floor. The present
       rules keep the flat test against the floor of the middle and late
       regions and also use it to gate rule 5, and 40 equal taps at N = 64
       with P = 0 are clamped on every link at 10 and 30 dB (``make model
       MODEL_ARGS="--long --channels 400"``).
     - ``long_channel_far``
   * - D15
     - Review. A main tap at 0 and a 5-tap cluster of the same power at
       taps 46 to 50 (N = 64), or a 16-tap cluster at 96 to 111 (N = 128).
       The cluster lies in the far region and raises the floor, so rule 3
       took 21 of the 63 links with more power past the prefix than inside
       for noise at N = 64, and 22 of 31 at N = 128 and 0 dB, where the
       rules before the change had clamped 10.
     - high
     - The noise test also needs the floor to be no more than twice the
       inner region. The fix also clamped when Snoise > Sin outright, and on
       the model at N = 64 and 30 dB, 160 of the 167 links (of 256) with
       more power past the prefix than inside were then clamped and none
       fell to NOISE_ONLY. The present rules drop the outright test, allow
       the floor three times the inner region and take the middle region as
       the floor when the late region holds more than four times its power
       (D24). With a Rayleigh main tap and a cluster of the same mean power,
       97% of the links at N = 64 and 95% at N = 128 are clamped at 30 dB
       and none falls to NOISE_ONLY, but at 0 dB 68% and 78% fall to
       NOISE_ONLY (``make model MODEL_ARGS="--long --channels 160"``). The
       rules of this section clamped 88% and 69% at 30 dB, and at 0 dB 85%
       and 96% fell to NOISE_ONLY, on the same draws.
     - ``tb_tapdet`` (both conditions, tie and one step either side),
       ``make model MODEL_ARGS="--long --channels 160"``
   * - D16
     - Review. The register text said that ``LONG_RATIO`` = 0 disables
       rules 2 and 3, which after the renumbering named the noise test.
     - low
     - The text names the echo and head tests.
     - no test
   * - D17
     - On the standard tone maps a weak link falls to NOISE_ONLY at Lmin:
       at 4x4 with four symbols, 36% to 77% of the links of
       the 5- to 12-tap profiles at 0 dB, 4% to 32% at 5 dB and up to 11%
       at 10 dB. The noise alone of D11
       looks the same to every rule, because the held values of a wide
       null band carry the noise of one edge tone into the taps next to
       tap 0.
     - medium
     - Reduced by the first-taps part of rule 3 (D23), which leaves links
       in a deep fade. Of the links of the 5- to 12-tap profiles, 13% to
       37% fall to NOISE_ONLY at 0 dB, up to 10% at 5 dB and up to 1.2% at
       10 dB, at every N and both prefixes with P = 0 or CP. Stated as a
       limit in the interface specification and listed as a known issue.
     - ``make model MODEL_ARGS="--long --channels 160"``
   * - D18
     - A channel that lies wholly in the precursor window (P = 4, 3 taps
       at d = -3, every tone used) is flagged NOISE_ONLY with L = Lmin on
       63 of 64 links, although the window keeps it, because the scan looks
       at taps 0 to CP - 1. The rules before the change did the same.
     - medium
     - None, listed as a known issue. The present rules do the same with
       every tone used (``make model MODEL_ARGS="--offset --channels
       160"``, P = 4, d = -3), and on the standard map 3 taps at -8 to -6
       with P = CP = 16 fall to NOISE_ONLY on 31% of the links at 10 dB and
       on none at 30 dB (``make model MODEL_ARGS="--long --channels 160"``).
     - ``make model MODEL_ARGS="--offset --channels 160"``,
       ``make model MODEL_ARGS="--long --channels 160"``
   * - D19
     - A strong precursor wrapped to the end of the response with P = 0 (a
       fixed tap at 63 about as strong as the main tap at 0, N = 64): the
       tap in the tail sets Emax above every E3, so the scan has no hit,
       and links where it carries less than the taps inside fall to
       NOISE_ONLY (50 of 256 links of the model at +0.5 dB, and 31 of 32
       with the rules before the change).
     - medium
     - None, listed as a known issue. A precursor window covers such a
       tap. Rule 5 clamps the link when the tail holds more than half as
       much power above the floor as the taps inside (D25). With two
       Rayleigh taps of equal mean power at taps -1 and 0 and P = 0, 9% to
       25% of the links fall to NOISE_ONLY at N = 64 and 512, at 10 and 30
       dB, about as many as with the rules of this section. With P = CP at
       N = 64, at most 9% do (``make model MODEL_ARGS="--long --channels
       160"``).
     - ``make model MODEL_ARGS="--long --channels 160"``
   * - D20
     - A single path at taps CP - 3 to CP - 1 makes the hit CP, so the link
       is flagged LONG at L = CP although the channel fits the prefix (32
       of 32 links for a path at tap 13, N = 64). The rules before the
       change did the same.
     - low
     - None. A channel that reaches the prefix edge cannot be told from one
       that runs past it.
     - no test
   * - D21
     - Noise alone with very few known tones (one tone, or 16 contiguous
       tones at N = 64) is not flagged: the interpolation makes the whole
       response one smooth ramp. With every 16th tone used, half of the
       links of a clean 5-tap channel are LONG. The rules before the change
       were no better.
     - low
     - None.
     - no test
   * - D22
     - A channel that fills most of the symbol, so that the far region
       holds channel too, is flagged NOISE_ONLY (40 equal taps at N = 64
       with P = CP = 16: 255 of 256 links on the model).
     - low
     - Fixed for channels of up to 2.5 CP by the fixed floor regions
       (D24). A channel that reaches into the late region still leaves no
       floor region to noise. With P = 0, 48 equal taps at N = 64 are
       clamped on 50% to 58% of the links and 56 equal taps fall to
       NOISE_ONLY on 99%, and at N = 512 on a band map 384 equal taps are
       clamped on 45% to 74% and 448 fall to NOISE_ONLY on every link, at
       10 and 30 dB. Stated as a limit in the interface specification.
     - ``make model MODEL_ARGS="--long --channels 160"``

Floor regions and the first taps
--------------------------------

Two faults remained in the rules of the previous section. The decision now
takes its floor from two fixed regions instead of the far region, rule 3
also tests the first N/16 taps against the last N/16, and rule 5 compares
the inner region with the floor when the inner region is not flat, and the
tail with the floor (rules 1 to 8 of "Tap statistics and decision" in the
interface specification). The figures of the failing cases of D23 to D25
were measured with the tables of ``make model MODEL_ARGS="--long --channels
160"`` on the model of their time, and the figures of the fixes are the ones
that the named target gives now. Rows D23 and D24 are the faults and D25 a
fault of the first version of the change. Rows D26 to D29 came from a review
of the present rules by a reader who had not written them and who, with the
requirements and the specification alone, worked cases through the
bit-accurate model. Unless a row says otherwise, its figures are on the
bit-accurate model at 4x4 with four symbols, three iterations, the standard
map and the registers at reset, and no make target repeats them.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D23
     - Clean links at low SNR fell to Lmin with NOISE_ONLY although their
       channel stood above the noise. With every tap of the 5-, 8- and
       12-tap profiles at its mean power and a random phase, so that no
       link is in a fade, 4x4 on the standard map with CP = N/4 at 0 dB,
       73% to 85% of the links at N = 64 and 92% to 96% at N = 512 fell to
       NOISE_ONLY with P = 0, and 93% to 100% with P = CP. At 5 dB up to
       23% did with P = CP. The 12-tap profile at N = 64, 0 dB and P = 0
       reached -5.2 dB NMSE. Noise alone puts power in the taps next to
       tap 0 on both sides, and the noise test took a channel whose power
       inside the prefix was of the same order for noise.
     - high
     - Rule 3 also needs the first N/16 taps to hold no more power than
       the last N/16 plus twice the floor, because a channel puts its power
       after tap 0 only. With the same channels at most 3.8% of the links
       fall to NOISE_ONLY at 0 dB and none at 5 dB, and the 12-tap profile
       reaches -9.6 dB (``make model MODEL_ARGS="--long --channels 160"``).
       Noise alone at 200 LSB rms still falls to NOISE_ONLY on every link
       at N = 512 and on at least 398 of 400 per configuration at N = 64
       (``make model MODEL_ARGS="--long --channels 400"``). Links in a deep
       fade remain (D17). With seed 193 two links of the 12-tap packets of
       ``weak_channel_decision`` lie inside the allowance and fall to
       NOISE_ONLY, so the case and its ``_no_excision`` version are known
       issues.
     - ``weak_channel_decision``, ``weak_channel_decision_no_excision``,
       ``make model MODEL_ARGS="--long --channels 160"``
   * - D24
     - Channels past the prefix were not clamped with the precursor window
       open, because the far region, the last N/4 taps of the inner
       region, moved towards tap 0 as P grew and came to hold channel. At
       N = 64, CP = 16 and P = CP, Rayleigh channels of 32 equal taps (2
       CP) were clamped on 28% to 43% of the links at 10 and 30 dB, and
       40 equal taps on none, every link falling to NOISE_ONLY. At N = 512
       on a band map (tones 6 to 250 and 262 to 506) with P = CP = 128, 256
       equal taps were clamped on 11% to 33% and 320 on none. With P = CP/2,
       40 and 320 equal taps were clamped on 36% to 69%.
     - high
     - The floor comes from the middle region [7N/16, 11N/16) and the late
       region [11N/16, 15N/16), which do not move with P, and the middle
       region is taken when the late region holds more than four times its
       power. Rule 5 compares the inner region with that floor when the
       inner region is not flat and clamps when its power above the floor
       exceeds a quarter of that inside. Channels of 2 CP and 2.5 CP equal
       taps with P = CP/2 and CP are clamped on 99.4% to 100% of the links
       at 10 and 30 dB (``make model MODEL_ARGS="--long --channels 160"``).
       A channel that reaches into the late region is left (D22).
     - ``long_channel_open_precursor``,
       ``long_channel_open_precursor_no_excision``, ``make model
       MODEL_ARGS="--long --channels 160"``
   * - D25
     - First version, rule 5 without its test of the tail. A path just
       before tap 0 with P = 0 lies in the tail, which the first version
       of rule 5 left out. With two Rayleigh taps of equal mean power at
       taps -1 and 0, 51% to 56% of the links fell to NOISE_ONLY at N = 64
       and 512, at 10 and 30 dB, against 9% to 25% with the rules of the
       previous section, whose excess test counted the tail.
     - medium
     - Rule 5 also clamps when the tail holds more than half as much power
       above the floor as the taps inside. 9% to 25% of these links fall
       to NOISE_ONLY, as before the change (D19, ``make model
       MODEL_ARGS="--long --channels 160"``).
     - ``tb_tapdet``, ``make model MODEL_ARGS="--long --channels 160"``
   * - D26
     - A short cluster that crosses tap 11N/16, the boundary between the
       middle and the late region. N = 64, CP = 16, P = 0, 30 dB, Rayleigh
       taps at 0 to 3 with half of the power and 8 taps at 40 to 47 with the
       other half. 100 of 160 links hold more power past the prefix than
       inside, and 79 of them are not clamped. 69 fall to NOISE_ONLY with
       L = 1 and 10 end unflagged at L = 3 or 4, with a median NMSE of
       -0.4 dB against -3.3 dB on the clamped links. On link 0 of packet 0
       in iteration 3, taps 40 to 43 lie in the middle region and 44 to 47
       in the late region, which holds more than four times as much, so the
       floor is the middle region and holds channel. The inner region then
       counts as flat, the tail part of rule 5 does not fire, nor does rule
       2 (43.2e9 against 46.7e9), rule 3 fails on its first N/16 taps
       alone, and Emax is a cluster tap, so no E3 reaches 3 Emax and rule 6
       gives Lmin. Of 8-tap
       clusters starting at 20 to 56 in steps of 2, only those starting at
       38, 40 and 42 fail (28% to 44% of the links NOISE_ONLY, 30% to 40%
       unflagged), and one wholly in the late region is clamped on about
       97%. With a cluster of N/8 taps at 5N/8 to 3N/4 - 1 as strong as
       the main taps, 68 of 95 such links are not clamped at N = 128, 45 of
       87 at N = 256 and 36 of 96 at N = 512. At N = 512 with
       ``LONG_RATIO`` = 0, 24 taps at 340 to 363 are clamped on none of 160
       links (71 NOISE_ONLY, 89 unflagged), and at the reset
       ``LONG_RATIO`` rule 2 clamps all 160. The reason given for the floor
       regions, that a late cluster leaves the middle region to noise, fails
       once the cluster puts at least a fifth as much power in the middle
       region as in the late region.
     - high
     - None, listed as a known issue, because the RTL is final for this
       release.
     - no test
   * - D27
     - Rule 7 flags clean channels shorter than the prefix LONG at high
       SNR. N = 64, CP = N/8 = 8, P = 0, the 5-tap profile: 9 of 160 links
       are LONG with L = CP at 30 dB, 67 at 40 dB and 115 at 50 dB. The
       estimate's own leakage from the null tones makes the hit CP (p[5] to
       p[7] sum to 39,735 against 3 Emax = 24,582, with Emax at tap 63).
       The 8-tap profile at CP = 8 and 30 dB is flagged on 104 of 160 links,
       and the 12-tap profile at CP = 16 and P = 16 on 64 of 160 at 40 dB
       and 142 at 50 dB. The 5-tap profile at CP = 8 and 10 dB is flagged by
       rule 7 on 1.1% of the links (double precision, 200 packets). Flagged
       links have the same NMSE as the rest. Rule 7 is that of the previous
       rules.
     - medium
     - None, listed as a known issue, because the RTL is final for this
       release. The flag costs no accuracy, and 40 and 50 dB lie above the
       requirements' range of 0 to 30 dB.
     - ``make model MODEL_ARGS="--long --channels 160"``, whose CP = N/8
       rows show clean channels flagged LONG at 30 dB without naming the
       rule. No test runs above 30 dB.
   * - D28
     - Noise alone at 200 LSB rms on a map that uses half of the band
       (tones 1 to N/4 - 1 and 3N/4 to N - 1), 10 packets. At N = 64, CP =
       16 and P = 0, 26 of 160 links end unflagged at L = 3 to 14 and 3 are
       EXCESS, and at N = 512, CP = 128 and P = 3, 63 of 160 end unflagged
       at L = 4 to 9. In double precision 20% to 38% of the links end
       unflagged at every N, both prefixes and P = 0, 3 or CP. Rule 3 fails
       on its first N/16 taps alone. On a comb map that uses every third
       tone, noise alone falls to NOISE_ONLY on only 0% to 33% of the links
       and clean channels are flagged LONG on up to 100%, for a cause that
       has not been worked out.
     - medium
     - None, listed as a known issue, because the RTL is final for this
       release.
     - no test
   * - D29
     - A timing offset with the precursor window open, at low SNR. N = 64,
       CP = 16, P = 4, the 12-tap profile 2 samples early, 5 dB: 33.4% of
       the links end at L = 1 with NOISE_ONLY (20 packets), against 2.2%
       with no offset (double precision, 60 packets), and the NMSE of those
       links is -7.5 dB against -11.9 dB. At 10 dB 2.9% do (-7.2 against
       -15.6 dB). The early taps lie among the last N/16 taps, so the first
       N/16 no longer stand above them and the first-taps part of rule 3
       passes.
     - low to medium
     - None, listed as a known issue, because the RTL is final for this
       release.
     - no test
