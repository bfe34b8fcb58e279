.. ----------------------------------------------------------------------------
.. known_issues.rst : open issues, missed targets and weaknesses
.. ----------------------------------------------------------------------------

#######################
Heifer-SCL known issues
#######################

1 Open items
============

The items below are known and not yet closed. Each has its reason. No test of the suite
is known to fail.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Reason
   * - Gate-level checks, one test
     - ``gl-test`` runs one test (``job_blind_l2``, one seed) on the netlist, with
       two-state gates and plain flop models, so X is not propagated there. The X
       check is ``gl-reset`` in Icarus. Neither target runs in CI, because both need
       the netlist of ``make synth``.
   * - Progress proof scope
     - The ``hfs_progress`` proofs close at k = 6 for the decode core at ``L_MAX`` = 2
       and N = 32 and 64 only, ``hold_prove`` and ``hold_prove_n64`` with the builder's
       ready free. N above 64 and larger ``L_MAX`` are covered only by the core-checker
       assertions in simulation, not by the proofs.
   * - Request queue full behind a held outcome
     - No core test fills the sequencer's request queue while the builder holds an
       outcome. A request-room fault that overfills it passes ``core/sweep.1``,
       ``core/random.1`` and ``core/bound.1`` and is caught only by
       ``hfs_progress/hold_prove``.
   * - Scheduler proof scope
     - ``hfs_search_scheduler/prove`` closes at k = 2 for jobs of up to 9 descriptors
       in the full 48-entry scheduler. Longer jobs are checked only by the checker's
       assertions in the tests, because at 48 descriptors the induction step did not
       finish in 15 minutes.
   * - Coverage exclusions on proofs
     - No line point is left unreached. Three wait arms, the sequencer's fork and end
       waits and the PBCH record scan's wait for the command slot, are excluded
       because ``make formal`` proves them unreachable. The end-wait proof rests on
       the parity-leaf rules of the code tables, which the code checker asserts in
       every test that holds the constructor but no proof covers. Verilator 5.052
       never counts an ``if`` or ``case`` arm whose statement is a ``return``, so
       eight such arms are excluded although they run.
   * - Worst-case timing set
     - A 32-CCE CORESET holds at most eight independent level-4 DCIs, so the
       48-hypothesis set in ``timing`` has eight full decodes and 40 that the CRC stops
       late (after leaf 383 of 512). A set of 48 full decodes cannot be built at the
       ports.
   * - RTL simulation in Icarus
     - Icarus Verilog 13 cannot read the packed-array parameters of
       ``hfs_polar_tables_pkg``, so the RTL runs in Verilator only. The gate-level
       check reads the netlist and is not affected.
   * - Statistical checks
     - The tests that require no FOUND on noise (``noise_l8``,
       ``job_corner_noise_l8``) depend on their fixed seeds. A false pass has a
       probability of about 1e-5 per hypothesis at L = 8 with 32 entries.
   * - Decode-core bench and reset
     - The decode-core bench does not reset the core in mid-decode. The top-level
       tests ``reset_mid`` and ``reset_decode`` do.
   * - Store contention seen only inside
     - The ``contention`` tests place candidates so that their rate recovery meets the
       core's macro reads, but the overlap cannot be seen at the ports. The cover
       points ``c_store_read_denied`` and ``c_store_read_in_decode`` show that it
       happens in the suite. The sensitivity threshold of those tests (90 percent of a
       follower's rows must change its record in the model) was set after the first
       results, which were at least 98 percent.
   * - Stream overflow check
     - ``stream_edges`` shows that a dropped 433rd beat written over store row 0 would
       change the records. A stray write to another row would not be caught by it.
       The bank-checker assertion that every store write stays below row 216 covers
       writes past the end in every test.
   * - Store mapping proved only at the port
     - The formal harness of the CCE buffer stops at the store port of the bank array.
       The trio and row mapping of the bank array is checked in simulation, by shadow
       copies of every row in the bank checker, and not proved.
   * - Macro read claimed one cycle early
     - The sequencer claims the macro read port one cycle ahead from the next node. It
       also claims a cycle in which the last row of an operation is held back for
       request room, and a store read then waits that cycle. This happens only while
       the result builder holds an outcome. ``top/backpressure``, ``top/holdoff`` and
       ``core/holdoff`` have such cycles (cover point ``c_read_claim_row_held``). Their
       records match the model, and the decode-core bench checks every store read.
   * - Rate recovery below N = 128
     - The sub-block deinterleaver of the rate recovery moves whole groups of four
       LLRs, which stay inside one sub-block only for N of 128 and above. At N = 32 and
       64 it would place soft bits wrongly, and three or four quads of a step could
       fall in one channel column, where the two-cycle write takes only two. No hypothesis reaches it with such N, because
       every candidate has E = 108 AL and A of at least 12 (front-checker assertion
       ``a_hyp_span``), which gives N of at least 128. The code constructor and the
       decode core are tested down to N = 32 in their unit benches, the channel buffer
       only from N = 128.
   * - Interleaver lookup past K
     - The code constructor's interleaver lookup is exact only for an information
       index below K. The decode core looks one index ahead, so after the last
       information leaf it reads index K and never uses the value. The core checker
       asserts that every value taken by an information leaf or a rate-1 bit is the one
       looked up, at an index below K (``a_pi_index_below_k``).
   * - Rate-recovery margin in the rate bench
     - A level-16 fill takes 112 to 115 cycles in the rate bench, not counting denied
       cycles, against the bench's own limit of 120, because the fetch and capture
       stages add two cycles to each fill.
   * - ``CNT_CYCLES`` saturation
     - The saturation of ``CNT_CYCLES`` at 2^32-1 is not tested, because a job would
       have to run for 2^32 cycles.
   * - Seed-dependent test goals
     - Several random tests end with goals of their own (a read of the last store row,
       a FOUND record with sign errors, a stream still running at DISCARD, a dropped
       beat that changes the records), which some seeds did not reach although the
       records matched the model. In a sweep of about 10,000 runs on new seeds, four
       such benches failed at about one seed in 250. Each was changed so that its goal
       is reached by construction, and the failing seed is a test of its own. Other
       goals of this kind may still miss on seeds that have not been run.
   * - Soak checks under backpressure
     - ``soak`` checks the cycle bounds of records only in jobs whose output was always
       ready, which it rarely draws. It does not judge STREAM_ERR during a job whose
       own stream overflows, judges LOADED, RECEIVING and CCE_COUNT only from two
       cycles after the take, and polls the state of a job cut by a reset rather than
       judging each read. With the assertions off, it did not catch mutant m25 (the
       scheduler's last-member flag stuck at 1), which the scheduler checker catches.
   * - START during a short stream in the bench
     - The bench's job runner, when it starts a job while a stream is being sent,
       waits for half of the stream's beats. A stream of a few beats could end before
       it looks and hang the test until the watchdog. No test has shown it, and
       ``soak`` starts such streams before or after START.

2 PDCCH demodulator
===================

The items below concern the PDCCH demodulator. Every unit of it is in the RTL and
tested, and none of the items is a known data corruption or hang. No test of its suite
is known to fail. One target, the standard-cell area, is missed.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Reason
   * - Standard-cell area over its limit
     - ``make synth-demod`` reports 0.0101 mm² of standard cells against the limit of
       0.01 mm². The first synthesis gave 0.0122 mm². Combining at half the rate, fewer
       pipeline registers, shared multipliers and a leaner noise unit brought it close
       to the limit, and the flow's area script for ABC gave more area (0.0105 mm²), so
       it is not used. About 2,800 µm² are flops, most of them the pilot buffers of
       the estimator and combiner (2,520 flops) and the REG exponents (768 flops).
       Moving the exponents into the 64 unused rows of the data store is the next step.
   * - Mutant m40 waived
     - m40 sets the reset value of the noise unit's fallback flag to one. The
       registers copy the flag only in the cycle in which a load ends, when the noise
       unit writes it, so the reset value reaches no port and no test can kill it.
   * - Coverage, proofs, link figures and layout not yet run
     - The demodulator's RTL is left out of the coverage gate (``COVERAGE_LATER`` in
       the Makefile), it has no SymbiYosys proof, the link-level comparison of its
       model with double precision and the perfect-knowledge loss have not been run,
       and it has no layout piece. These come with the demodulator's closure. The
       model already has the double-precision and perfect-knowledge modes.
   * - Chain runs left out of coverage
     - The chain bench's runs are not merged into the coverage report. After
       ``chain/reset_mid_image.2`` resets both blocks, the decoder stays idle for a
       whole load with unreset rate-recovery registers holding random values, and its
       combinational logic then takes the branch that an exclusion shows no hypothesis
       can take (N below the smallest code of a hypothesis). The decoder's own benches
       define its coverage.
   * - Unit benches
     - Only the load back end (estimator, combiner and noise unit) and the emitter have
       benches of their own. The intake, the DMRS generator, the registers, the ring
       and the store are tested at the top level and in the chain.
   * - ABORT with a first beat or a length error
     - No test of the suite places the access phase of an ABORT in the cycle in which
       the first beat of a load is taken, in the cycle of a beat that makes a length
       error, or in the cycle in which ``LENGTH_ERROR`` sets. The outcomes that the
       specification's requests table gives for them were read from the RTL. ``soak``
       draws ABORTs after random beats but does not aim at these cycles.
   * - Signal power with DMRS in used bundles only
     - With the precoder granularity of the REG bundle, a transmitter may send the DMRS
       only in the bundles that carry a PDCCH. The residual energy stays unbiased, but
       ``SIGNAL_POWER`` then counts the empty pilots. The stimulus always sends the
       DMRS on every RB, so this case is not tested.
   * - Chain bench timing
     - The chain bench checks the 480-cycle image bound on its 32-CCE cases but not the
       load bounds, because its source inserts gaps. The load bounds are measured by
       ``demod/timing.1`` and ``demod_backend/timing.1``.
   * - Stimulus regeneration
     - ``script/demod-stimulus`` regenerates every committed case and compares it byte
       for byte. The channel draws come from NumPy's generator, and a last-digit
       difference of ``exp`` on another host could change one rounded input sample and
       fail the comparison without a design fault.
   * - Fewer mutants than the decoder
     - Sixteen mutants were drawn over the demodulator's units (m34 to m49), eight in
       control logic and eight in the datapath, against the decoder's thirty, to keep
       the CI run within its time.
