.. ----------------------------------------------------------------------------
.. design_review.rst : design review findings and their coverage
.. ----------------------------------------------------------------------------

########################
Heifer-SCL design review
########################

1 Findings
==========

The architecture was reviewed before design work by reviewers who were given only the
requirements and the architecture, and a second time by reading the architecture
against the requirements. The move of the CORESET store into the LLR macros was reviewed
the same way against the requirements, the architecture and the specification (DR-9 to
DR-11). That review recounted the macro bits, the rows, the read-port contention and
the rate-recovery time and found no budget broken.

The channel buffer was then split into four columns with one write port each (the
architecture, section 5), because a flop array taking four writes on any row and quarter
did not pass detailed routing. The split was reviewed against the requirements and the
architecture (DR-12 and DR-13). That review recomputed the mother code length of each
level (N = 128 at level 1, 256 at level 2, 512 at level 4 and above and for PBCH), the
column of every quad at every puncturing offset, the top-stage reads, the release of the
buffer, reset in mid-fill and the cycle budgets, and found that all of them hold. At
most two quads of a step share a column, and repetition occurs only at N = 512, where
the four quads of a step lie in four columns.

Each finding below was shown with a failing case. The table gives the fix taken into
the specification and the test or run that covers it. Section numbers in the table are
those of the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 26 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-1
     - Job 1 decodes CORESET S1 and job 2 is started before S2 arrives. The buffer still
       holds S1, so job 2 decodes the old slot, and a START during a half-received S2
       decodes a mix of both.
     - High
     - LOADED flag set by TLAST and taken by the job. A started job waits for TLAST
       (sections 5.2 and 6.3).
     - Top-level tests ``start_order`` and ``stream_rules`` (START before and during
       a stream, two jobs back to back).
   * - DR-2
     - PBCH job with a clean MIB. The survivor mask is the union of descriptor lists,
       which is empty in PBCH mode, so every path is dropped at parity bit 8.
     - High
     - PBCH checks all 24 parity bits unmasked with a one-entry mask and picks the
       lowest-metric path (sections 11.13 and 11.15). PBCH START with a non-empty
       queue is refused, and fewer than 8 loaded CCEs give INVALID.
     - Top-level tests ``job_pbch_l1``, ``job_pbch_l8`` and ``pbch_rules`` (refused
       START with descriptors queued, short streams giving INVALID).
   * - DR-3
     - N = 256, L = 2, fork at leaf 251. The combine of node 248 to 251 needs the clone's
       partial sums from its parent's bank while the f of node 252 to 255 writes
       stage-1 LLRs to its own bank, so one pointer per stage set at the prune is wrong
       for one of them.
     - High
     - Separate LLR and partial-sum pointer tables, clones copy all pointers, and every
       write of a stage moves every live lane's pointer of that kind to its own bank.
     - Reference-count assertions of the core checker (``a_llr_write_owned``,
       ``a_flop_write_owned``, ``a_psum_write_owned``), run in every test that holds
       the core. Decode-core tests ``core/sweep`` and ``core/random`` (forks next to
       information bits, rate-1 nodes followed by leaves and rate-0 nodes). The
       ``hfs_ownership`` proof of ``make formal``.
   * - DR-4
     - L = 2, A = 40. A path that fails the first parity bit is removed, so the live
       count falls below min(2^i, L) and the invariant fails in ordinary decodes.
     - Medium
     - Superseded by SR-1. Failing paths are flagged, not removed, so the invariant
       holds exactly as the requirements state it (section 12).
     - Live-count assertion of the path checker (``a_live_count``), run in every test
       that holds the path unit.
   * - DR-5
     - PDCCH START with an empty queue. No record is ever produced, the job never
       ends, and configuration and input stay blocked until reset.
     - High
     - A PDCCH job with an empty queue ends at once with JOB_DONE and no record,
       without taking the buffer (section 6.1).
     - Top-level tests ``empty_job`` and ``reset_decode`` (empty job started in the
       first cycle after reset).
   * - DR-6
     - An invalid descriptor sharing a key with a valid one became a member and got two
       records, and SKIPPED against INVALID was undefined once the budget was reached.
     - Medium
     - Validity is decided first. Members are valid descriptors with equal keys, and
       SKIPPED applies to valid descriptors only (sections 7.1 to 7.3).
     - Top-level tests ``desc_rules`` (invalid descriptors sharing keys with valid
       ones, invalid descriptors after the budget, budgets 0, 1 and exact) and
       ``random_job``.
   * - DR-7
     - Each LLR bank half is 1,920 bits, so a wrapper that chose macros by size put all
       of them in flops, adding area and missing the macro requirement.
     - Medium
     - Each memory wrapper instance selects macro or flops by an explicit parameter.
     - ``make synth``, which reports the macro count and bits.
   * - DR-8
     - The architecture's cycle and area estimates were low.
     - Low
     - Estimates corrected. Partial sums are shared by pointer and never copied.
     - Cycle figures from the top-level tests ``timing`` and ``job_timing_worst``,
       area from ``make synth``.
   * - SR-1
     - L = 8, noise-only candidate, one RNTI. If four paths pass parity bit 7 and
       failing paths are freed, the selection at each later parity bit keeps both
       children of every path, one child of each always matches, and noise passes the
       CRC almost every time.
     - High
     - A failing path is flagged (mask zero), keeps competing and can never win. The
       decode ends when every path is flagged (section 11.13).
     - False-alarm check of ``script/model`` on noise-only candidates. Top-level tests
       ``noise_l8`` and ``job_corner_noise_l8`` (no FOUND over noise at L = 8).
   * - SR-2
     - CORESET A is loaded and idle while the source starts CORESET B just before
       START for A. B overwrites A, and A's descriptors are decoded on B's soft bits
       with no error.
     - High
     - ``s_axis_tready`` is low while a CORESET is loaded and unused, and
       ``CTRL.DISCARD`` drops an unused CORESET (section 5.3).
     - Top-level test ``stream_rules`` (a second stream held off while a CORESET is
       loaded, DISCARD releasing it).
   * - SR-3
     - Hypotheses of different A with the output stalled. The builder reorders h0's
       latched bits with a permutation that the constructor has already replaced by
       h2's, so a FOUND record carries a wrong payload.
     - High
     - Decided payload bits are stored at index Pi(k), in payload order, so no table
       is needed once the decode ends (section 11.12).
     - Top-level test ``holdoff`` (output held for 6,000 cycles with hypotheses of
       different sizes decoded behind it).
   * - DR-9
     - N = 512, L = 8, with rate recovery of a level-16 candidate in the second half of
       the decode. A store read is granted in one cycle, the core reads every trio in
       the next, and rate recovery holds its whole pipeline, so it misses the data,
       which lasts one cycle at the macro outputs. The next hypothesis gets 16 wrong
       channel LLRs with no error.
     - High
     - A granted read is captured in exactly the next cycle, and a denied read holds
       only the address stage of rate recovery (section 1.1).
     - Top-level test ``contention`` at ``L_MAX`` = 8 and 2 (N = 512 decodes
       followed by level-16 candidates and by candidates that repeat past N), the rate
       bench with random core reads, and the front-checker assertion that every
       granted store read is captured in the next cycle (``a_grant_captured``).
   * - DR-10
     - The architecture let the first beat of a new stream clear LOADED while the
       specification holds ``s_axis_tready`` low while LOADED is set. A store-write
       guard built from the architecture would let stream B overwrite an unused
       CORESET A.
     - Medium
     - The architecture follows the ready rule of section 5.3, and the store is
       written only by accepted beats (section 1.1).
     - Front-checker assertion that no store row is written while LOADED is set, a
       job holds the buffer or the core decodes (``a_store_write_idle``). Top-level
       tests ``stream_rules`` and ``stream_edges`` on the new store.
   * - DR-11
     - The bank array's multiplexers on the macro write data, address and enable and
       on the read address add a gate to the f/g-to-macro path, which synthesis closed
       at +1.9 ps.
     - Medium
     - The write ports follow the hold flag, a flop that changes only between jobs.
       The core writes an LLR row from its result register one cycle after computing
       it, with a second bypass, and announces its macro reads from a sequencer flop
       (section 1.1).
     - Setup slack and the end points of the worst paths in ``make synth``.
   * - DR-12
     - An N = 512 decode releases the channel buffer and then reads the macros for about
       15 cycles. The next hypothesis is level 1 with shortening (A = 40, N = 128), and
       its first step has quads in columns 0, 1, 2 and 0, so it needs two write cycles.
       The free cycle that the step generator left behind the step passes while the
       step waits for its store grant. The next step is granted one cycle later and
       captured over the pending quad, so channel LLRs 16 to 19 are wrong or that
       step's quads are lost.
     - High
     - The two-cycle mark is made when the step is built and travels with it. The
       fetch register stays empty for the cycle after a marked step leaves it, granted
       or reading nothing, so the second write cycle never meets the next step
       (section 1.1).
     - Top-level test ``chan_columns`` in ``top`` and ``top_l2`` (level-1 and level-2
       candidates with shortening and with puncturing right behind an N = 512 decode),
       rate test ``small_codes`` with random store-read refusals, the rate-checker
       assertions ``a_gap_after_double``, ``a_no_capture_while_pending`` and
       ``a_second_write_alone``, the front-checker assertions ``a_write_once`` and
       ``a_fill_complete``, and the cover point ``c_double_step_read_denied``.
   * - DR-13
     - The architecture took the columns of a step from N and the step number. With
       puncturing, soft bit 0 lands on y_{N-E}, so at N = 128 (E = 108) soft bits 0 to
       15 fall in sub-blocks 5 to 8 (columns 1, 2, 3 and 0), and with shortening in
       sub-blocks 0 to 3 (columns 0, 1, 2 and 0). A schedule keyed on the step number
       alone is wrong in one of the two modes and writes two quads into one column in
       one cycle, losing one of them.
     - Low
     - Steps are counted over the positions of y, puncturing offset included, and each
       quad takes its column from its own position (section 1.1).
     - Top-level test ``chan_columns`` with puncturing at N = 128 (A up to 23) and
       N = 256 (A up to 70) as well as shortening, rate test ``small_codes`` over every
       A at levels 1 and 2, the rate-checker assertions ``a_double_mark_matches``,
       ``a_double_has_one_copy`` and ``a_double_small_codes``, and the cover points
       ``c_double_write_n128_puncturing``, ``c_double_write_n128_shortening``,
       ``c_double_write_n256_puncturing`` and ``c_double_write_n256_shortening``.

2 PDCCH demodulator
===================

The plan of the PDCCH demodulator was reviewed before its design against the
requirements and the decoder's interface specification. The review checked the DMRS
positions and c_init, the restart of the scrambling sequence at each candidate, the RE
mapping order, the interleaver and bundle sizes, the alignment of candidates to
multiples of L, that one image per level places every candidate where the decoder
reads it (ceil(13.5 N_CCE) beats give the decoder a CCE count of N_CCE at odd and even
N_CCE), the LLR factor and the residual variance, the macro types and bits (49,152,
with no margin), the output bandwidth and the cycle targets, and found that they hold.

Each finding below was shown with a failing case. Section numbers in the table are
those of the demodulator interface specification, and the tests are those of the
``demod`` and ``demod_emitter`` benches and the model check.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 26 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-14
     - READY was a write-one-to-clear interrupt bit that also gated images. A handler
       clears every status bit at READY and then queues levels 1, 2, 4 and 8, and all
       four commands are dropped with IMAGE_ERROR, so the decoder never gets the
       CORESET.
     - High
     - ``READY`` is a read-only state bit, cleared only by START, ABORT and reset. The
       interrupt cause is ``LOAD_DONE``. Commands can be queued from START on and wait
       for ``READY`` (sections 6.2 and 7.1).
     - Test ``demod/handler.1``: the handler clears every status bit at LOAD_DONE and
       queues four images, all bit-exact with the model, and commands queued during
       the load run after it.
   * - DR-15
     - CORESET 0 of 48 RBs, one symbol, interleaved with 8 bundles and n_shift equal
       to a cell identity of 500. One conditional subtraction gives f(0) = 492 instead
       of 4, outside the owner table, and every interleaved image is wrong.
     - High
     - n_shift is 0 to 1007 and is reduced modulo the bundle count by a shift-subtract
       remainder once per load (sections 10.1 and 10.11).
     - Tests ``demod/shift.1`` and ``demod_emitter/shift.1`` with n_shift of 0,
       N_B - 1, N_B, 274 and 1007, bit-exact, and the owner-table check of the model
       check ``script/demod-model`` against an independent interleaver.
   * - DR-16
     - Configuration writes were refused only during a load or an image. A driver
       writes the next slot's CORESET (one symbol, 24 RBs) before asking for this
       slot's level-2 image (two symbols, 48 RBs). The image is 54 beats instead of 216
       and reads the wrong rows, with no error.
     - Medium
     - START copies the configuration into a shadow, and the load and its images use
       only the shadow (sections 4.1 and 6.1).
     - Test ``demod/config_writes.1``: the next configuration and a new LLR scale are
       written between the images and during one, and the images match the model of
       the first configuration.
   * - DR-17
     - START, then ABORT before the upstream sends anything. The intake drains up to
       TLAST and swallows the next slot's CORESET, so every later START pairs with the
       wrong REs.
     - Medium
     - ABORT drains only a load whose first beat has been taken. Before that it ends
       the load at once with ``s_axis_tready`` low (section 6.4).
     - Tests ``demod/abort_load.1`` and ``demod/abort_load.2``: ABORT before the first
       beat and in mid-load, each followed by a full load that is bit-exact, and the
       intake-checker assertions ``a_abort_before_first_beat`` and
       ``a_abort_drains``.
   * - DR-18
     - The plan called the pilot LS estimate a sign change and a swap. For pilot bits
       (0, 0), h = 1 and y = 23170 + j23170, every sign change or swap of y is 45 or
       135 degrees off, and MRC then puts half the LLRs at zero.
     - Medium
     - e_I = a·y_I + b·y_Q and e_Q = a·y_Q - b·y_I with the pilot signs, one addition
       and one subtraction, the factor √2 absorbed by the gain (section 10.3).
     - The LS check of ``script/demod-model`` against a double-precision LS on every
       pilot phase, and every bit-exact test of the ``demod`` and ``demod_backend``
       benches.
   * - DR-19
     - At one symbol and one antenna an RB is 6 beats. With three fixed RB slots, RB n
       can be read only after RB n + 1 is complete and must be read before RB n + 3
       starts, so any estimator latency stalls the input on every RB.
     - Medium
     - The RB buffer is a ring of 512 REs in input order, and the intake stalls only
       when a write would overwrite an unread RE (section 12).
     - Test ``demod/timing.1``, which measures the load time at one symbol and one
       antenna and at three symbols and four antennas against B + 160 cycles, and the
       assertions ``a_write_no_overwrite`` of the intake checker and
       ``a_released_behind_written`` of the combiner checker.

A reset of the demodulator alone in the middle of an image leaves a downstream decoder
with part of a packet. The specification therefore states that a system resets both
blocks together (section 9), and the chain test ``chain/reset_mid_image`` does so.
