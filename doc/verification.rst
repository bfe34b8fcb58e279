.. ----------------------------------------------------------------------------
.. verification.rst : test plan, checks and what was run
.. ----------------------------------------------------------------------------

############################
Heifer-SCL verification plan
############################

1 Approach
==========

The block has one transaction-level reference model, ``dv/model``, written in C from
the interface specification alone. It takes a job (mode, list size, budget, RNTI table,
descriptors and CORESET LLRs) and returns the exact record stream, and it exposes its
stages (code construction, rate recovery, one decode) for the unit benches. The
testbenches call it over DPI-C, and expected values come only from it, from py3gpp or
from hand-written expectations taken from the specification.

The stimulus comes from py3gpp 0.6.0 through NumPy (``dv/scripts``). Committed CORESETs
live in ``dv/tests/cases`` with their generator. Every bench runs with assertions on,
fixed seeds, random initial state (``--x-assign unique --x-initial unique`` and
``+verilator+rand+reset+2``) and a cycle watchdog.

2 Levels
========

The benches and checks are listed below. All run in ``make test`` unless marked.

+-------------------------+--------------------------------------------------------------------+
| Bench or check          | Scope                                                              |
+=========================+====================================================================+
| ``script/model``        | model against py3gpp: clean DCIs at every level, both sides of     |
|                         | the puncturing and shortening switch, repetition beyond 3N,        |
|                         | nrBCH MIBs, double precision at L = 1 against                      |
|                         | ``nrPolarDecode``, noise-only false alarms, and an independent     |
|                         | reading of the search rules                                        |
+-------------------------+--------------------------------------------------------------------+
| ``script/stimulus``     | committed jobs equal their generator, and every truth line is      |
|                         | decoded again with py3gpp                                          |
+-------------------------+--------------------------------------------------------------------+
| ``script/code-tables``  | generated tables and constructor output against py3gpp             |
+-------------------------+--------------------------------------------------------------------+
| ``mem``, ``mem_full``   | memory wrapper, macro and flop variants, also at 92 by 32 bits     |
|                         | (``mem_full``)                                                     |
+-------------------------+--------------------------------------------------------------------+
| ``code``                | code constructor against the model, every N from 32 to 512, all    |
|                         | rate-matching modes, PBCH, reset in mid-build                      |
+-------------------------+--------------------------------------------------------------------+
| ``rate``                | CCE buffer, bank array store, rate recovery and channel buffer     |
|                         | against the model, every level, full-scale LLRs, overflowing       |
|                         | streams, reset, with random core reads that deny store grants      |
+-------------------------+--------------------------------------------------------------------+
| ``core_path``,          | path unit against its own reference of specification sections      |
| ``core_path_l2``        | 11.12 and 11.13, at ``L_MAX`` = 8 and 2                            |
+-------------------------+--------------------------------------------------------------------+
| ``core``                | decode core beside the bank array against the model at L = 1 to    |
|                         | 8, N = 32 to 512, node shortcuts, ties, flagged paths, clean       |
|                         | codewords, cycle bound, with random store reads under the core     |
+-------------------------+--------------------------------------------------------------------+
| ``top``, ``top_l2``     | the block at ``L_MAX`` = 8 and 2 against the model (section 3)     |
+-------------------------+--------------------------------------------------------------------+
| ``make coverage``       | line and branch coverage and the cover points (section 5)          |
+-------------------------+--------------------------------------------------------------------+
| ``make formal``         | SymbiYosys proofs (section 6)                                      |
+-------------------------+--------------------------------------------------------------------+
| ``make mutants``        | 32 planted faults (section 7)                                      |
+-------------------------+--------------------------------------------------------------------+
| ``make link``           | link-level comparison, outside CI (section 8)                      |
+-------------------------+--------------------------------------------------------------------+

The unit benches run the tests below, named as in the test list of the Makefile.

+-------------------------+--------------------------------------------------------------------+
| Test                    | Purpose                                                            |
+=========================+====================================================================+
| ``mem/random``,         | random writes and reads of the macro and flop variants against a   |
| ``mem_full/random``     | reference array                                                    |
+-------------------------+--------------------------------------------------------------------+
| ``code/single``         | directed and random hypotheses one at a time, every N and          |
|                         | rate-matching mode that exists                                     |
+-------------------------+--------------------------------------------------------------------+
| ``code/stream``         | hypotheses back to back through the double buffer                  |
+-------------------------+--------------------------------------------------------------------+
| ``code/reset``          | reset in mid-build                                                 |
+-------------------------+--------------------------------------------------------------------+
| ``rate/directed``       | every level, both switch points, PBCH and repetition beyond 3N,    |
|                         | one hypothesis at a time, then DISCARD and streams that end        |
|                         | short, inside a store row and past 32 CCEs, each offered while     |
|                         | the one before is held                                             |
+-------------------------+--------------------------------------------------------------------+
| ``rate/random``         | random stream lengths and LLR profiles (full scale included),      |
|                         | random candidates and random core reads and writes, with the next  |
|                         | stream offered during a job                                        |
+-------------------------+--------------------------------------------------------------------+
| ``rate/small_codes``    | every payload size A at levels 1 and 2, with shortening and        |
|                         | puncturing, under random core reads that deny store grants, so     |
|                         | steps written over two cycles wait for their grant                 |
+-------------------------+--------------------------------------------------------------------+
| ``rate/reset``          | reset in mid-stream, in mid-fill and with the channel buffer full, |
|                         | each followed by a beat in the first cycle after reset             |
+-------------------------+--------------------------------------------------------------------+
| ``core_path/random``,   | random selections and parity checks against the bench's own        |
| ``core_path_l2/random`` | reference                                                          |
+-------------------------+--------------------------------------------------------------------+
| ``core/sweep``          | every list size and N, node shortcuts, ties, flagged paths and     |
|                         | clean codewords                                                    |
+-------------------------+--------------------------------------------------------------------+
| ``core/random``         | 240 random hypotheses                                              |
+-------------------------+--------------------------------------------------------------------+
| ``core/bound``          | 12 hypotheses of N = 512, L = 8, A = 140 back to back against the  |
|                         | 2,400-cycle bound                                                  |
+-------------------------+--------------------------------------------------------------------+

3 Top-level tests
=================

Every top-level test compares each record beat and TLAST with the model, checks the
record count, the counters, JOB_DONE and ``irq``, the truth lines of the stimulus, and
the cycle bounds of the specification while the output is ready. The tests are listed
below.

+--------------------------+--------------------------------------------------------------------+
| Test                     | Purpose                                                            |
+==========================+====================================================================+
| ``job_blind_l1`` to      | blind search at L = 1, 2, 3, 4 and 8 over CORESETs with DCIs at    |
| ``job_blind_lN``         | every level, noise-only candidates and wrong-RNTI DCIs             |
+--------------------------+--------------------------------------------------------------------+
| ``job_pbch_l1``,         | PBCH from ``nrBCH`` at L = 1 and 8                                 |
| ``job_pbch_l8``          |                                                                    |
+--------------------------+--------------------------------------------------------------------+
| ``job_corner_*``         | ties at the prune, CRC-flagged paths, full-scale LLRs, level 16,   |
|                          | the puncturing and shortening switch at L = 8, one RNTI matching   |
|                          | twice, overlapping candidates, noise at L = 8                      |
+--------------------------+--------------------------------------------------------------------+
| ``timing``               | worst-case set of 48 hypotheses, every N = 512, L = 8, A = 140     |
|                          | record spacing, and each descriptor as a job of its own            |
+--------------------------+--------------------------------------------------------------------+
| ``job_timing_worst``     | the same set as a job file                                         |
+--------------------------+--------------------------------------------------------------------+
| ``regs``, ``access``     | reset values, every access rule of specification sections 3, 4     |
|                          | and 6.4                                                            |
+--------------------------+--------------------------------------------------------------------+
| ``empty_job``            | empty-queue job, then a normal job                                 |
+--------------------------+--------------------------------------------------------------------+
| ``desc_rules``           | duplicates, invalid descriptors sharing keys, budgets 0, 1, H,     |
|                          | 48 descriptors and a refused 49th push                             |
+--------------------------+--------------------------------------------------------------------+
| ``pbch_rules``           | refused PBCH START, short streams giving INVALID, budget ignored   |
+--------------------------+--------------------------------------------------------------------+
| ``start_order``,         | START before and during a stream, back-to-back jobs, a second      |
| ``stream_rules``         | stream held off, DISCARD, overflow, DISCARD in the TLAST cycle     |
+--------------------------+--------------------------------------------------------------------+
| ``reset_mid``,           | reset in mid-job with traffic on all ports, and an APB access and  |
| ``reset_decode``         | an input beat in the first cycle after reset                       |
+--------------------------+--------------------------------------------------------------------+
| ``backpressure``,        | output held for thousands of cycles with records of different      |
| ``holdoff``              | sizes behind it, then random ready                                 |
+--------------------------+--------------------------------------------------------------------+
| ``random_job``,          | random jobs back to back, random list sizes, stream gaps and       |
| ``random_list``          | backpressure                                                       |
+--------------------------+--------------------------------------------------------------------+
| ``irq_race``             | W1C and DESC_PUSH against the cycle a job ends                     |
+--------------------------+--------------------------------------------------------------------+
| ``noise_l8``             | noise CORESETs at L = 8 with all 32 entries enabled, no FOUND      |
+--------------------------+--------------------------------------------------------------------+
| ``contention``           | level-8 and level-16 candidates, some repeating past N and some    |
|                          | starting inside a store row, decoded right behind N = 512          |
|                          | hypotheses, so their rate recovery meets the core's macro reads,   |
|                          | with the output always ready and under backpressure                |
+--------------------------+--------------------------------------------------------------------+
| ``chan_columns``         | level-1 and level-2 candidates with shortening and with puncturing |
|                          | decoded right behind an N = 512 decode, so their two-cycle         |
|                          | channel-buffer steps wait on the core's macro reads                |
+--------------------------+--------------------------------------------------------------------+
| ``stream_edges``         | streams of 1, 27, 81, 189, 405, 431, 432 and 433 beats and a       |
|                          | stream after DISCARD, each followed by a job over its last whole   |
|                          | CCEs                                                               |
+--------------------------+--------------------------------------------------------------------+
| ``reset_edges``          | reset in mid-stream and during an N = 512 decode, then an APB      |
|                          | access and a stream beat in the first cycle after reset and a      |
|                          | job whose records depend on the first store row                    |
+--------------------------+--------------------------------------------------------------------+
| ``clean_sizes``          | DCIs encoded in the bench at the payload edges of every level      |
|                          | (K = E at level 1, A = 139 and 140 at level 2, A = 12 at every     |
|                          | level) with correct signs at full scale, wide and small            |
|                          | magnitudes, and some with 4 percent sign errors, at list sizes     |
|                          | 1 to ``L_MAX``, each clean one FOUND with its payload and RNTI     |
+--------------------------+--------------------------------------------------------------------+
| ``end_restart``          | START swept across the cycle in which a PBCH or a PDCCH job ends,  |
|                          | with the next CORESET held behind the job, so a START in the first |
|                          | idle cycle meets the stream's first beat                           |
+--------------------------+--------------------------------------------------------------------+
| ``overflow_race``        | W1C of STREAM_ERR swept across the cycle in which the 433rd beat   |
|                          | sets it and across the 434th beat, which must not set it again     |
+--------------------------+--------------------------------------------------------------------+
| ``tlast_start``          | START placed from three cycles before to two cycles after the      |
|                          | TLAST beat of streams of 1, 9, 31 and 32 CCEs, the first           |
|                          | descriptor being a DCI encoded in the bench on the last CCE        |
+--------------------------+--------------------------------------------------------------------+
| ``reset_end``            | reset swept across the end of a job, from before its record        |
|                          | leaves to after JOB_DONE, with the beats out before it checked as  |
|                          | a prefix of the model's record, then a first-cycle APB write and   |
|                          | stream beat and a job over the new stream                          |
+--------------------------+--------------------------------------------------------------------+
| ``irq_cross``            | W1C writes of several causes swept across the cycle in which       |
|                          | STREAM_ERR or JOB_DONE is set, where the other written causes must |
|                          | clear and the event's own bit stay set, and an empty job's         |
|                          | JOB_DONE set in the cycle of a stream's STREAM_ERR with a W1C of   |
|                          | every cause in that cycle                                          |
+--------------------------+--------------------------------------------------------------------+
| ``job_boundary``         | counters kept over refused STARTs and idle commands, locked writes |
|                          | refused from the second cycle of a job, CNT_CYCLES counting every  |
|                          | busy cycle, and back-to-back reads swept across the end of a job,  |
|                          | where BUSY, QUEUE_COUNT, JOB_DONE and the final counters must      |
|                          | change in one cycle                                                |
+--------------------------+--------------------------------------------------------------------+
| ``stream_status``        | STATUS read back to back on both phases across streams of 1, 2, 3, |
|                          | 13, 14, 27, 432 and 433 beats, where RECEIVING, LOADED and         |
|                          | CCE_COUNT must follow the first beat and the TLAST beat, a one-    |
|                          | beat stream never shows RECEIVING and no beat is stalled           |
+--------------------------+--------------------------------------------------------------------+
| ``shared_key``           | 48 descriptors of one key over lists with and without the DCI's    |
|                          | RNTI and a list with no enabled entry, under backpressure, with    |
|                          | budgets 0 and 1 and a second key, two members at indices 20 and 47 |
|                          | among invalid descriptors, and PBCH jobs at other list sizes in    |
|                          | between                                                            |
+--------------------------+--------------------------------------------------------------------+
| ``tied_paths``           | sets of two or four codewords that agree on every soft bit the     |
|                          | candidate keeps and pass the CRC under different RNTIs, so their   |
|                          | paths end with equal metrics, decoded at every list size with      |
|                          | members through every list, beside all-zero and ternary            |
|                          | candidates, and a PBCH block of two tied MIBs. A FOUND record must |
|                          | carry a word of its list at metric zero                            |
+--------------------------+--------------------------------------------------------------------+
| ``cce_edges``            | DCIs encoded in the bench that end on the last loaded CCE at both  |
|                          | ends of each level's payload range, with the stream ending inside  |
|                          | the next CCE, descriptors one CCE or one payload bit past the      |
|                          | limits, and output stalls of hundreds of cycles inside records     |
+--------------------------+--------------------------------------------------------------------+
| ``tail_members``         | queues whose last 0, 1, 8 or 46 entries are further members of the |
|                          | first hypothesis, behind an INVALID record or an early-stopped     |
|                          | decode, so the job's last record leaves before the scan passes     |
|                          | them, with the end of the job held to 8 cycles after that record   |
+--------------------------+--------------------------------------------------------------------+
| ``soak``                 | 200 random steps against the model: random jobs over the committed |
|                          | CORESETs and over noise, DCIs and MIBs encoded in the bench with   |
|                          | overlapping candidates, shared keys and a repeated RNTI value,     |
|                          | refused STARTs, budgets 0 to 63, streams before, during and after  |
|                          | START and past 32 CCEs, the next CORESET held behind a job,        |
|                          | DISCARD, idle commands, and resets that cut a job, each followed   |
|                          | by an APB write and a stream beat in the first cycle after it.     |
|                          | STATUS, the counters, the interrupt registers, JOB_CFG, the queue  |
|                          | and the RNTI table are read at random during the jobs, locked      |
|                          | writes are tried while a job's last record is held, and irq is     |
|                          | checked after W1C and enable writes between steps                  |
+--------------------------+--------------------------------------------------------------------+

The ``L_MAX`` = 2 build (``top_l2``) runs ``regs``, ``access``, ``desc_rules``,
``pbch_rules``, ``random_list``, ``reset_mid``, ``contention``, ``chan_columns``,
``clean_sizes``, ``job_boundary``, ``shared_key``, ``tied_paths``, ``cce_edges``,
``job_blind_l1``, ``job_blind_l2``, ``job_blind_l4``, ``job_pbch_l1`` and ``soak``. There
the START of ``job_blind_l4`` (L = 4) must be refused with CONFIG_ERR, as the model expects.

4 Assertions
============

Bound checker modules in ``rtl/checkers`` hold the concurrent assertions and are bound
in every bench that holds their unit. The four invariants of the specification are
asserted as follows.

- Live paths after the q-th selection are exactly min(2^q, L) (path checker).
- Every LLR and partial-sum row is written with a reference count of one, derived from
  the pointer tables (core checker).
- A FOUND record names an enabled entry of its list (entry 0 for PBCH), and its payload
  and metric are those of a live lane whose CRC-attached block leaves that entry's RNTI
  as the CRC24C remainder (zero for PBCH). No lower enabled entry of the list passes
  for that lane. ``RNTI_ENTRY`` and ``METRIC`` are zero in every other record (result
  builder checker).
- Each descriptor yields exactly one record, and the job ends only when all are out
  (scheduler checker).

The result builder checker rebuilds each lane's block from the decided bits, parents
and live lanes of the core's decide port, and divides it by g(x) itself, so the FOUND
check does not rely on the path unit's accumulators, masks or payload bits. It reaches
the decide port and the RNTI values through ``hfs_top``, so it is bound in the
top-level benches only. It does not check that the winner has the lowest metric among
the passing lanes, nor that a NOT_FOUND record had no passing lane, and it takes the
decide port's parents as given. Those are covered by the comparison with the model.

The handshakes (APB, both streams, hypotheses, code tables, channel buffer ownership,
decisions, outcomes, record commands) and the FIFOs carry their own assertions.

The shared macros of the bank array carry the following assertions (bank, front and core
checkers).

- No store read is granted in a cycle with a core macro read, and one is granted in
  every other cycle that has a store read request.
- Every granted store read is captured in the next cycle, and a request holds until it
  is granted.
- No store row is written while LOADED is set, a job holds the buffer or the core
  decodes, and the core writes only while a job holds it.
- LLR writes stay in macro rows 0 to 14 and store writes in rows 15 to 31, and every
  macro read or write has a client.
- A stream's last store row is written with its TLAST beat, and every row is written
  before the job takes the buffer and before the first store read.
- Every store and LLR read returns the last row written there (shadow copies).
- An LLR row is written one cycle after its execute cycle with a reference count of
  one, no remap falls between the two, and the second bypass is taken exactly when a
  read issued in the write cycle hits the written row.

The channel buffer and the steps of rate recovery that are written over two cycles
(double steps) carry the following assertions (front and rate checkers). The rate
checker is bound in the rate and top-level benches.

- Every quad of the channel buffer, named by row and column, is written at most once
  per fill, and at ``fill_done`` the written quads are those of positions 0 to 127, 255
  or 511 (``a_write_once``, ``a_fill_complete``).
- A step is marked double exactly when one of its quads shares a column with an
  earlier quad of the step (``a_double_mark_matches``), only at N = 128 and 256
  (``a_double_small_codes``), and only when it combines no repeated copies
  (``a_double_has_one_copy``).
- No two quads that share a column are written in the same cycle
  (``a_column_once``).
- The fetch register is empty in the cycle after a double step leaves it
  (``a_gap_after_double``). No step reaches the write registers while the second half
  of a double step is pending (``a_no_capture_while_pending``), and the second write
  cycle has the write stage to itself (``a_second_write_alone``).

Four one-line faults of the two-cycle write were applied to copies of the tree with the
rate checker removed: no gap after a double step, a double mark from the group number
alone, late quads never written, and no step ever marked double. Each was stopped by
``a_write_once`` or ``a_fill_complete`` in ``rate/small_codes.1`` and
``top/chan_columns.1``, and with every assertion switched off
(``+verilator+noassert``) both tests still failed each fault on a data mismatch against
the model. ``top/contention.1`` passed under all four, because its candidates all have
N = 512.

5 Coverage
==========

``make test`` builds every Verilator bench once with line and user coverage and runs
each test there, and ``make coverage`` merges the data of those same runs and counts the
line points of ``rtl/*.sv`` other than the generated table package. Verilator's line
points include every arm of ``if``, ``case`` and ``?:``, so the figure covers lines and
branches together. Each exclusion is listed with its reason in
``dv/coverage/exclusions.txt``. The target fails below 90 percent or when a cover point
is missed.

The 47 cover points are in ``rtl/checkers/hfs_cover_checker.sv``: each aggregation level
and PBCH decoded, list sizes 1, 2, 3, 4 and 8, puncturing, shortening, repetition and
repetition beyond 3N, each record status, a shared hypothesis, the budget reached, the
output held (also inside a record), a refused push and refused STARTs, stream overflow,
DISCARD, W1C meeting an event, reset in a job, early stop with one and with several
paths, rate-1 forks and bits, rate-0 nodes, ties at the prune, a store read denied by a
core read, a store read granted while the core decodes, a stream ending in the middle of
a store row, a read of the last store row, a second channel write cycle at N = 128 and
at 256, each with puncturing and with shortening (``c_double_write_n128_puncturing`` to
``c_double_write_n256_shortening``), and a double step whose store read is denied
(``c_double_step_read_denied``).

6 Formal
========

``make formal`` runs SymbiYosys on harnesses in ``dv/formal`` that hold immediate
assertions. Every property also exists as concurrent SVA in a bound checker, in the
unit's own checker or in ``rtl/checkers/hfs_formal_mirror_checker.sv``, and runs in the
top-level benches. An undecided proof, an error or a time-out fails the target. The
tasks are listed below.

==========================  ==================================================  ===================
Unit                        Properties                                          Method
==========================  ==================================================  ===================
``hfs_result_fifo``         order kept, nothing lost or duplicated (tracked     k-induction, k = 20
                            beat), level and flags exact, output held under
                            backpressure, nothing taken in reset
``hfs_desc_queue``          count follows pushes and clears, entries hold what  k-induction, k = 4
                            was pushed, a full queue is unchanged by a push
``hfs_chan_buffer``         ownership set by ``fill_done`` and cleared by       k-induction, k = 4
                            ``release_buf``, reads on both ports return the
                            data written before ``fill_done``, with free
                            writes of one row per column a cycle
``hfs_cce_buffer``          ``s_axis_tready`` rule, LOADED, RECEIVING and       k-induction, k = 4
                            CCE_COUNT against a reference, one STREAM_ERR at
                            beat 433, store row writes with their zero
                            padding, the grant rule and the read data after a
                            grant, against a store model whose read port the
                            core takes at will
``hfs_regs``                ``pready``, every ``pslverr`` cause, locks,         k-induction, k = 6
                            commands, W1C with the event winning, registered
                            ``irq``
``hfs_search_scheduler``    one record per descriptor in order, budget,         bounded check to
                            hypotheses in queue order and in step for both      depth 26, at most
                            consumers, take and hold, progress within           3 descriptors
                            4·count + 8 cycles
``hfs_ownership``           every LLR and partial-sum row of                    proof by abc pdr
                            ``hfs_sc_datapath`` and ``hfs_psum_network`` is
                            written only while the writing lane alone
                            references it, at ``L_MAX`` = 4 for N = 32 to 512,
                            with the operations, remaps, combines and starts
                            free within the sequencer's rules and the macro
                            write one cycle late
``hfs_progress``            the decode core at ``L_MAX`` = 2, N = 32, with      k-induction, k = 6
                            free code tables and the outcome always taken,
                            keeps the rules that the ownership proof assumes
                            and ends a decode within 231 cycles (the
                            specification's bound scaled to N = 32 is 311)
==========================  ==================================================  ===================

The scheduler is checked to a bounded depth because a full proof did not finish in
10 minutes.

The ownership harness drives the pointer logic with free inputs, so it covers orders of
operations that no test reaches. Its rules on the inputs (operations are runs of rows of
one stage, starts and remaps only with nothing in flight, every parent of a live lane was
live) are asserted on the real sequencer and path unit by the core checker in every test
and by the progress harness.

The progress harness closes its induction by tying the cycles spent at the current
node to an exact count in every wait state of the sequencer, with the request queue
empty and each selection or rate-1 result in flight only in the state that awaits it.
These invariants hold only while the outcome is taken at once, which the harness
assumes. In the block the result builder can hold the outcome, so the core checker
asserts the same rules in every test with the wait lengths checked only while no
outcome is held (``a_leaf_time``, ``a_settle_time``, ``a_fork_time``, ``a_bits_time``
and the queue, selection and rate-1 assertions beside them). Lowering any one weight of
the harness's cost measure makes the induction fail, so the weights are exact at
N = 32. The exact counts rest on every operation being a single row, which holds only
at N = 32.

Each ``.sby`` file also has a cover task that shows its harness reaches the states the
properties are about.

7 Mutants
=========

``dv/mutants/mutants.tsv`` holds 32 deliberate one-line faults. The first 30 were drawn
once with ``shuf`` over the unit files, half in control logic, and two more were drawn
in the bank array when it was added, one in control logic and one in the datapath. Row
m21 left the table when its line in the interleaver table went away, and a third draw
over the rewritten rate recovery and channel buffer added m33 in control logic. Each is
applied to its own copy of the tree and run against the test named in its row. A build
error or a time-out is not counted as a kill. At most two survivors may be waived, each
with its reason in the table.

A copy keeps only its logs once its row has a result, so the run holds the objects of
about half as many builds as it has jobs. A build error is reported with the first
system or compiler error of its logs, which tells a full disk apart from a mutant that
does not compile.

8 Link level
============

``make link`` compares the bit-true model at L = 8 with its double-precision decode
over AWGN QPSK at three points, 2,000 frames per Es/N0 value, and runs the RTL on 300
of those frames against the model. It is not part of CI because it takes several
minutes.
