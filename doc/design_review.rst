Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it. They worked concrete cases through it and reported only faults they
could show. A second review of the same architecture added the cases marked
R2, and a review of the later admission and bank changes the cases marked R3.
Every finding of the first two reviews has its fix in the design. A later
finding whose fix is partial says so in its row and stands in the known
issues of the README. Each row names the test that covers it. Every named test runs in ``make test`` and passes, and a row whose
test or run does not exist yet says so.

Test names are ``module::testcase`` for the top-level cocotb tests in
``dv/tests`` and ``dv/unit/<unit>::testcase`` for unit tests. A top-level test
runs in both builds unless ``dv/tests/test_top.py`` limits it to one, as it
does for ``top_upsets::idle_slot_double_error`` and
``top_upset_target::upset_target`` (default build only) and for the two
shared-count cases of S-4.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - DR-1
     - A double error in a slot's list codeword reads as uncorrectable, and
       the read-modify-write of a later append re-encodes the wrong head as a
       clean word. A walk then runs into another crossing's entries and a
       release splices a live list into the free list.
     - serious
     - A read-modify-write never rewrites a codeword that was read as
       uncorrectable. The record is refused and the bank is quarantined.
     - ``top_upsets::slot_double_error``
   * - DR-2
     - A prefetch pop reads the link of the last free entry while a release
       splices onto it, and commits a stale next pointer. The spliced list
       leaks and a live entry is handed out twice.
     - serious
     - The bank alone owns head, tail and count and counts pops at issue. A
       splice onto a list that is empty after pops in flight loads head and
       tail without a link write. A pop in flight on the spliced entry takes
       the spliced head.
     - ``dv/unit/bank::splice_with_pop_in_flight`` covers the first two
       measures. It splices onto a free list that a pop in flight has just
       emptied, with the pop in either stage of its link read, and onto a
       tail while the pop of another entry is in flight.
       ``dv/unit/bank::random_traffic`` adds splices beside pops of other
       entries. In every unit and top-level test the bank checker asserts
       that a splice never links onto a prefetched entry
       (``splice_tail_is_free``), and the entry checker that a pop never
       takes a listed entry. The third measure is taken in no test. A pop of
       the free-list tail takes the count to zero at issue, so a splice while
       that pop is in flight loads head and tail and writes no link. Only an
       upset that the code cannot detect, such as a valid codeword of a
       higher free count, can reach it. The bank checker asserts that a
       splice never writes the link of an entry whose pop is in flight
       (``splice_misses_pop_in_flight``). A k-induction proof of the same
       fact at one bank of 16 entries did not decide within 20 minutes and
       is not part of ``make formal``.
   * - DR-3
     - The receiver withholds event credits at latency 500. Buffers fill, an
       event cannot finish, release stops and the write pointer enters a slot
       that still holds an old crossing.
     - serious
     - Crossings are copied once into runs and released after the copy. A
       copy that misses its slot deadline is ended, the crossing is marked
       lost and released. Triggers keep their queue entries until sent.
     - ``top_load::credits_withheld``
   * - DR-4
     - A trigger accepted in the last cycle of a crossing is not yet in the
       queue when release frees that crossing at the boundary.
     - serious
     - Close and release actions start at the settle phase (phase 5), after
       every trigger and record checked before the boundary is written.
     - ``top_timing::trigger_every_phase``
   * - DR-5
     - A record that passes the open check in the last cycle of a crossing is
       written after the reader has taken the slot, so it is never delivered.
     - serious
     - The settle phase covers the admission pipeline, and admission never
       stalls between the open check and the index write.
     - ``top_timing::records_before_close_latency_4`` and
       ``top_timing::records_before_close_latency_500``
   * - DR-6
     - After a reset in mid-traffic, columns keep stale credits and the output
       credit counters restart while the receiver has nothing to return.
     - serious
     - ``ready`` is low in reset and in the relink sweep. Senders clear their
       credits while it is low, and the block grants four per column when it
       rises. The receiver grants its free words.
     - ``top_reset::reset_mid_traffic``, ``top_reset::ports_at_ready_rise``
       and ``top_reset::every_port_after_reset``
   * - DR-7
     - Six triggers of window 4 in consecutive crossings. A matcher that
       re-reads shared crossings for every event falls behind and abandons an
       event although the output never stalled.
     - serious
     - Each crossing is copied once into a run with a use count.
     - ``top_load::trigger_bursts``
   * - DR-8
     - With all columns backlogged, admission takes every index cycle, release
       starves and the write pointer laps an unreleased slot.
     - serious
     - A fixed 8-cycle index frame gives six cycles to admission, one to
       release and one to the reader.
     - ``top_load::all_columns_saturated``
   * - DR-9
     - A readback requested behind seven queued service words leaves after
       more than 64 cycles with the event channel saturated.
     - serious
     - Replies wait in a 4-entry queue served ahead of reports. A request that
       finds it full holds PREADY low.
     - ``top_targets::service_latency``
   * - DR-10
     - With one walker over every memory, single flips every 200 cycles
       build about two double errors per run.
     - minor
     - One walker per memory using every idle slot, with the data and link
       walkers of a bank on their own ports (S-6). The specification states
       the expected number of such words per run, 0.25 with the measured pass
       times.
     - ``top_upset_target::upset_target`` at SCRUB_INTERVAL 0 counts the
       coincidences (none in its run) and reports the pass times and the
       expected number.
   * - DR-11
     - A release that updates the usage counters in two stages misses an
       admission of the same column between them.
     - minor
     - Release returns four columns per cycle and admission merges each step
       with its own increment of the same cycle.
     - ``top_load::release_meets_admission``,
       ``dv/unit/admission::release_return_at_reserve`` and the admission
       checker's shared-count assertion
   * - DR-12
     - At latency 500 a half-range compare of the pointers reads current
       records as late.
     - minor
     - Every crossing comparison is an offset from the expiry pointer.
     - ``top_timing::latency_500_wraps``
   * - DR-13
     - A double error in the event buffer is found after the header has left.
     - minor
     - The record word carries its own uncorrectable flag.
     - ``top_upsets::event_buffer_double_error``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R2-1
     - At latency 500 a crossing with 128 records takes longer to copy than
       the time left before the write pointer returns to its slot.
     - serious
     - Partial. The slot deadline applies to every copy. A copy still running
       when the write pointer comes within four crossings of the slot is
       ended, the uncopied columns get their truncation bits and the crossing
       is released. The reader keeps four slot reads queued ahead of its walk
       and takes the catch-up cycle when it falls behind (CU rows), so a
       latency decrease under full admission load drains its backlog. Near
       latency 500 the deadline still ends copies of dense crossings
       with the output flowing, which the specification does not allow, and
       the README lists this as a known issue.
     - ``top_review::busy_crossing_before_slot``,
       ``top_deadline::latency_drop_under_load``, and the expected failures
       ``top_deadline::dense_crossing_latency_500``, ``_496``, ``_492`` and
       ``top_deadline::deadline_stress``
   * - R2-2
     - Records that passed the open check wait for prefetched entries past the
       settle phase and are appended after the reader took the slot.
     - serious
     - Admission reserves a prefetched entry before it takes a record, and
       nothing stalls between the open check and the index write.
     - ``top_timing::records_before_close_latency_4``
   * - R2-3
     - After a stall of more than 512 crossings a new trigger is matched by
       crossing number to an old run of the same 9-bit number.
     - serious
     - Triggers are bound to runs by descriptor index. A released crossing is
       never matched again.
     - ``top_review::trigger_after_512``
   * - R2-4
     - During a latency raise the trigger pointer holds. A run is freed after
       its only event, and a later trigger for the same crossing waits for a
       run that never comes.
     - serious
     - A run is freed only when its use count is zero, its crossing is behind
       the trigger pointer and that crossing's settle phase has passed.
     - ``top_review::latency_raise_holds_trigger``
   * - R2-5
     - A long stall with window 4 fills the run descriptors, and a crossing
       that reaches its deadline has no descriptor to be marked lost in.
     - serious
     - 128 descriptors, one for every crossing that 32 queued triggers of
       window 4 can cover.
     - ``top_review::descriptors_long_stall``
   * - R2-6
     - The header waits for the whole window to be copied, so a crossing of 64
       records misses the 48-cycle target.
     - serious
     - The header word leaves when the window's last crossing has closed. A
       summary word with the count, truncation bits and flags follows when the
       runs are complete.
     - ``top_review::dense_crossing_header``

Review of the scrubber and the audit
------------------------------------

The scrubber, the accounting audit, the single majority gate per triplicated
bit and the rule that ``ready`` falls only in reset were reviewed the same way
once they were specified. The rows with no fix are open and stand in the
known-issues list of the README.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - S-1
     - A double error in an index slot that holds no crossing is kept. The
       walker quarantines the bank of a list codeword again on every pass,
       records of that crossing are refused once it opens, and an
       uncorrectable column-count codeword leaves passes untrusted until the
       crossing is released a latency later.
     - serious
     - The index walker writes a slot that holds no crossing back as zero
       codewords, quarantines nothing for it and gives the audit zeros.
     - ``top_upsets::idle_slot_double_error``,
       ``dv/unit/scrubber::unused_slot_zeroed`` and
       ``dv/unit/scrubber::unused_slot_at_boundary``
   * - S-2
     - A column's usage compare falls between the index clear of a release
       and the usage return of its group, or between an admission's usage
       count and its index write, and reloads a wrong value.
     - serious
     - No change. The audit changes its sums with each usage return group in
       the cycle the counters change, and compares a column's sum plus an
       admission being written in that cycle.
     - The audit checker's assertion that no reload happens unless column
       counts were lost, in every top-level case of the default build except
       ``top_admission::usage_counter_double_error``, which loses a usage
       counter on purpose
   * - S-3
     - The free-count check runs while an entry is reserved by admission or
       popped and not yet in the prefetch, and quarantines a healthy bank.
     - serious
     - No change. A pop moves its entry from the free count to the prefetch
       in one cycle, and an entry reserved by admission stays in the bank's
       prefetch until its append, which is in the cycle of its index write.
     - The audit checker's per-bank count of 1,024 entries in every cycle,
       except in ``top_quarantine::audit_miscorrected_list_count`` and
       ``top_quarantine::audit_free_count_difference``, which deposit upsets
       that no decoder can see, and no quarantine in ``top_targets::loss`` and
       ``top_load::all_columns_saturated``
   * - S-4
     - A double error in the shared count is never repaired, so decisions above
       the reserve use a wrong pool count until reset.
     - serious
     - An uncorrectable usage or shared codeword starts a recount of the shared
       count from the usage counters, one column per cycle, merged with the
       updates of each cycle and written 16 cycles later. Until then records
       above the reserve are refused. The recount needs no audit pass, so it
       is exact within 17 cycles and works the same without the scrubber.
     - ``dv/unit/admission::shared_count_double_error`` and the admission
       checker's shared-count and recount assertions, and the top-level tests
       ``top_quarantine::shared_count_double_error`` (default build) and
       ``top_quarantine::shared_count_double_error_lite`` (lite build)
   * - S-5
     - A double error in the link word of an entry already in the prefetch
       quarantines the bank, although the word is never read again.
     - minor
     - A link scrub of an entry that is prefetched or waits for its append
       is counted and quarantines nothing, because the append rewrites the
       word. The same error in a free entry or a listed entry still
       quarantines the bank.
     - ``dv/unit/bank::prefetched_link_double_error`` (prefetched entry
       scrubbed before and after its append, listed entry, free entry) and
       ``top_upsets::prefetched_link_double_error``
   * - S-6
     - The data and link walkers of a bank share one scrub request, so each
       pass takes about twice as long as the architecture assumed and the expected
       number of coincidences per run rises from 0.25 to 0.45.
     - minor
     - Each walker has its own scrub port and write-back queue on the bank,
       and an idle bank serves both in the same cycle. The passes take about
       1,200 (data) and 1,600 (link) cycles under the loss traffic, and the
       expected number is 0.25 per run.
     - ``dv/unit/bank::both_scrubs_meet_read``, ``both_scrubs_meet_append``,
       ``both_scrubs_meet_splice``, ``both_scrubs_meet_release``,
       ``dv/unit/scrubber::walk_every_entry`` and
       ``top_upset_target::upset_target``, which reports the pass times
   * - S-7
     - With three banks out of service, six records below the reserve in one
       crossing can outrun the prefetch of the last bank.
     - minor
     - A record waits for a prefetched entry only while a bank in service has
       a free entry, and at most 16 admission cycles. Late records and records
       that the counts of the previous cycle refuse never wait, and with no
       free entry left every record is taken and refused. The outcome for one
       to four banks out is specified, and the six records are admitted over
       about three crossings.
     - ``dv/unit/admission::banks_out_full_rate`` and the admission checker's
       wait, prefetch and reserve assertions, and the top-level test
       ``top_quarantine::last_bank_in_service`` (both builds)

Review of the admission and bank changes
----------------------------------------

The new admission rules (shared-count recount, banks out of service, the wait
for a prefetched entry) and the bank rules (prefetched link words, separate
walker ports) were reviewed from the specification alone in the same way. Most
findings were ambiguities, and the specification now states the answer: a
reserved prefetched entry counts as a free entry (R3-2), the counter
codewords are decoded in every cycle and a single error is written back and
counted once (R3-6), the cycles a record waits and the bank it is given are
left free and visible on ``column_credit`` (R3-8, R3-17), a bank serves at
most one read in two cycles (R3-9), the column arbiter chooses again in
every cycle (R3-10), an append takes the oldest prefetched entry and a
reservation names no entry (R3-11), one global bank pointer starts at bank 0
(R3-12), a rebuilt bank starts with entries 0 and 1 prefetched (R3-13), and
the waiting bound holds for admission as a whole (R3-16). The pass times and
the expected number of meetings were recomputed (R3-14). The rows below are
the faults.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R3-1
     - Every entry is held and a column holds exactly its reserve. Its record
       is taken in the cycles between the usage return of a released
       crossing and the splice of that crossing's lists, finds no free entry
       and is refused, although its decision sees the column below its
       reserve.
     - serious
     - Release tells admission which banks receive a list of the slot it has
       read, from the cycle of the read data until the splice, and admission
       counts those banks as having a free entry. The record then waits for
       the prefetch instead of being taken and refused. The usage return
       keeps its timing.
     - ``dv/unit/admission::reserve_across_release_gap`` (admission, index,
       banks and release with every entry held, the record offered from two
       cycles before to seven after the release start, for a column of each
       usage group, with the release in phase 5 and in phase 1), which fails
       before the fix on the admission checker's ``reserve_finds_an_entry``
       assertion
   * - R3-3
     - A bank is quarantined between the take and the decision of a record
       that reserved its entry. Admission refuses the record while the Errors
       text said that the append is still written.
     - minor
     - An append decided before the quarantine is written, and a record
       decided after it is refused. The Errors text now says so.
     - None
   * - R3-4
     - A double error in one usage counter is copied into the shared count by
       the recount. A stored value too high closes the pool for every column,
       and one too low can admit above the pool and deny another column its
       reserve, until the audit reloads the column (until reset in the lite
       build).
     - serious
     - Every usage counter and the shared count is held in two SECDED
       codewords in both builds. A counter whose codeword reads
       uncorrectable takes the value of the other codeword and rewrites the
       bad one from it, so no scrubber is needed. Only a double error in both
       words of one counter at once is still copied by the recount.
     - ``dv/unit/admission::shared_count_double_error``, which deposits a
       double error in each word of a usage counter and of the shared count
       under traffic. ``top_admission::usage_word_double_error`` deposits one
       at a time in the first word of one usage counter, the second word of
       another and each word of the shared count, and ``top_admission::usage_counter_double_error`` in both words of one
       usage counter in the same cycle.
   * - R3-5
     - A recount reads a column before an audit reload of the same column and
       writes its sum after it, so the shared count keeps the difference.
     - serious
     - The recount merges an audit reload like an admission or a usage
       return.
     - None places a reload inside a recount. The admission checker's
       shared-count assertion runs in every top-level case.
   * - R3-7
     - A record that its decision will refuse by the pool or threshold test,
       the crossing's count cap or a recount waits for a prefetched entry.
       A record of another column behind it is taken after its crossing has
       closed and is refused as late, with no truncation bit.
     - minor
     - A record is taken without waiting when the counts of the cycle before
       the take refuse it by quota, by the pool (no capacity, full, or an
       untrusted shared count) or by the threshold, unless a usage return or
       an audit reload can reach its decision first. A record whose column has reached
       the count cap of its crossing is taken without waiting once a decision
       has seen the cap. It still reserves an entry when one is unreserved.
     - ``dv/unit/admission::refused_records_never_wait`` (quota, and no
       pool capacity), ``threshold_refusals_never_wait``,
       ``pool_full_refusals_never_wait``, ``recount_refusals_never_wait`` and
       ``count_cap_refusals_never_wait``. The last four fail before the fix,
       each on a record of the refused column that waits while another
       column's records meet a short prefetch.
   * - R3-15
     - A record taken without waiting because the counts of the previous
       cycle refuse it is refused when no entry is unreserved, although a
       usage return or a quota change in force at its decision would admit
       it.
     - minor
     - Partly. A record waits for an entry like any other when a usage
       return can reach its decision (a return to its column in the cycle
       before its take, the take cycle or the cycle after, or to any column
       for the pool and threshold cases), or an audit reload issued from two
       cycles before the take to the take cycle. A QUOTA or THRESHOLD change
       that takes effect at the boundary next to a take in phase 7 or phase
       0, and a bank back in service in the take cycle or the next, still
       leave the record refused.
     - ``dv/unit/admission::quota_across_release_gap`` (the gap case of R3-1
       with the columns at a quota of 64) for usage returns, and the
       admission checker's ``refusal_prediction_holds`` assertion in every
       unit and top-level case. None for configuration changes and banks
       back in service.

Review of the reader's catch-up cycle
-------------------------------------

The catch-up cycle, in which a crossing reader that has fallen behind the
trigger pointer takes phase 2 of the index ahead of admission, was reviewed
from the specification alone in the same way. It came with the two cases of a
latency decrease under Poisson load and of dense walks at latency 480, which
cut copies with the output flowing before it. The two-cycle walk on one bank,
added after that review, was reviewed on its own and gave the HW rows. Its
reviewer found the promise that admission never passes 16 admission-phase
cycles without a take to hold with a bank read every two cycles.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - CU-1
     - At latency 500 a crossing with 128 records closes eight crossings
       before its slot deadline. The 59 cycles left hold at most about 56
       event-buffer writes, so the copy is cut with the output idle. At one
       record per cycle a full run is certain only up to latency 475 for
       W = 1, 491 for W = 2 and 499 for W = 3 or 4.
     - serious
     - Slot reads cannot help, because the copy is bounded by the event-buffer
       write rate. A copy now outlives its slot: the crossing is held at the
       deadline and returned once its copy is complete (HD rows).
     - ``top_deadline::dense_crossing_latency_500``, ``_496`` and ``_492``.
   * - CU-2
     - Four records taken per crossing move the bank pointer one bank a take,
       so the first take of every crossing can go to the same bank. 128
       records of one crossing A, each the first take of its crossing, then
       sit in one bank, and at latency 480 the walk of three cycles a record
       does not fit in the 219 cycles between close and deadline.
     - serious
     - Partial. The reader issues the next read of a bank in the cycle the
       response of the previous one arrives, so one bank is walked one entry
       every two cycles (HW rows). 128 records in one bank still need about
       256 cycles, so the crossing is held at its deadline (HD rows).
     - ``top_deadline::one_bank_crossing_latency_480``.
   * - CU-3
     - Whether a phase 2 is a catch-up cycle depends on the reader's state,
       which the ports do not show, so a testbench cannot tell a catch-up
       from admission skipping a phase.
     - minor
     - The catch-up rule is stated exactly (a phase 2 in which the reader
       asks for a crossing two or more behind the trigger pointer), Requests
       that meet gives the outcome against a waiting record, a due release
       and a scrub, and the model takes every take from ``column_credit`` and
       lets release lose a phase 2 without a take. The index checker asserts
       that every catch-up cycle goes to the reader and that admission asks
       for none.
     - ``catch_up_cycle_served`` and ``admission_yields_catch_up`` in every
       top-level case, ``top_deadline::latency_drop_poisson`` and
       ``dense_walks_latency_480``.
   * - CU-4
     - With the first draft of the rule (any waiting read in phase 2), a
       trigger accepted in phase 7 for the crossing at the trigger pointer
       leaves its read waiting over phases 7 to 1, so every phase 2 went to
       the reader and admission ran at five records per crossing with the
       reader never behind.
     - minor
     - Only a read for a crossing two or more behind the trigger pointer
       makes a catch-up cycle. The crossing at the trigger pointer and the
       one before it wait for phase 6.
     - ``top_deadline::catch_up_only_when_behind`` (a take in every admission
       phase with a trigger in phase 7 of every crossing).
   * - HW-1
     - The two-cycle walk does not lift the limit of CU-1. At latency 500 a
       copy has about 57 cycles, fewer than any run cap, and a walk of the
       next crossing starts only when the previous one ends, so a window of
       four dense crossings delivers far less than its caps.
     - serious
     - As CU-1, by held crossings.
     - As CU-1, and ``top_deadline::deadline_stress``.
   * - HW-2
     - The specification did not say which link the next read of a bank
       uses when it is issued in the cycle the previous answer arrives, nor
       whether a read follows an uncorrectable link word. A raw pointer would
       deliver a wrong record after a single flip.
     - minor
     - The next read takes the corrected link that the bank holds in its
       second stage, so no decode lies between the RAM output and the next
       address, and no read follows an uncorrectable link word or the last
       entry that the list count allows. The reader's copy checker asserts
       that every read follows the links, including one issued as the
       previous answer arrives.
     - ``read_follows_links`` in every top-level case, the reader's copy
       proof (``make formal``, ``reader_copy``) and the upset cases of
       ``top_upsets`` and ``top_upset_target``.

Review of held crossings
------------------------

Held crossings let a copy outlive its slot. The reader keeps the slot word of
every run, release clears the slot of a crossing whose copy is not complete at
its deadline without returning its entries, and returns them once the copy
ends. The plan was reviewed from the requirements, the architecture and the
specification alone, before the rules below were settled, and gave the HD
rows.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - HD-1
     - WINDOW is 2 for a trigger A at crossing x−1 and 4 for a trigger B at x.
       Run x keeps the cap 128 of A and runs x+1 to x+3 take 64 each, so B
       needs 320 records of the 256-record event buffer. A walk waits while
       the buffer is full and only B can free it, so the event channel stops
       for good. The deadline cut used to break this loop.
     - serious
     - The new runs of a trigger take the largest power of two up to 256/W
       at which the caps of all its runs add up to at most 256 (32 for B). A
       cap is kept per run.
     - ``dv/unit/matcher`` case ``window_change_caps``, and the matcher
       checker's assertion that every event's caps fit the buffer.
   * - HD-2
     - At latency 500 with every column backlogged, seven closed crossings
       become due behind a held one, and release, served only in the settle
       phase, never clears that backlog. A return that waits until no release
       is due never starts, so the held entries and usage never come back.
     - serious
     - A return starts in phase 3, clear of the usage groups of releases that
       start in phases 6 to 3, and release starts nothing in phase 4 after it.
       A settle-phase release is never held back.
     - ``dv/unit/admission`` cases ``held_return_under_release_backlog`` and
       ``held_return_after_release_in_phase_2``, ``_5`` and ``_6``.
   * - HD-3
     - usage(c) was defined over crossings not yet released, but a held
       crossing is released from the index and keeps its usage, so a column
       at its quota could be admitted by the definition.
     - minor
     - usage(c) counts held crossings until their return, in the shared count
       as well.
     - ``top_deadline::event_stall_across_deadlines`` (pool test next to held
       usage).
   * - HD-4
     - Events were defined by 9-bit stamps, so a trigger 512 crossings after a
       held crossing would cover the records of both, and the header rule in
       offsets from the expiry pointer fails for a crossing behind it.
     - minor
     - An event holds the records admitted for the crossings of its window,
       and the header waits for trigger − T ≥ W − 1 or the end of the copy
       of its last crossing.
     - ``top_deadline::slot_reused_while_held``.
   * - HD-5
     - No audit pass is trusted while a crossing is held. If the output is
       throttled at latency 500 so that some crossing is held in every pass,
       usage lost to a double error in a slot's column counts is not restored
       and a column can be refused below its reserve.
     - minor
     - None in this design. Adding held crossings to the sums would need the
       kept column counts in the audit. The README lists it as a known issue.
     - ``dv/unit/scrubber`` case ``untrusted_pass_with_hold``.

Cluster compressor
------------------

The plan of the cluster compressor was reviewed the same way, by a reviewer who
read only the requirements, the plan and the hit buffer's link and event
formats. Every fix below is part of the compressor as built. Test names are
``module::testcase`` for the compressor's top-level cases in
``dv/cluster/tests``, which all run in both builds, and
``dv/cluster/finder::testcase`` for the finder's unit cases.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - CR-1
     - The compressor and the hit buffer leave reset together. The
       compressor grants its 16 credits at once, the hit buffer ignores them
       while its ``ready`` is low, and both sides then wait for ever. A reset
       of the compressor alone lets the sender keep its old credits and get
       eight more, so the buffer overflows.
     - serious
     - Credits are granted only once the sender's ``in_ready`` is high, and
       again after it falls and rises. A word that arrives without a credit
       is dropped and counted.
     - ``cluster_flow::ready_late``, ``ready_fall_idle``,
       ``ready_fall_mid_traffic``, ``word_without_credit_at_rise`` and
       ``word_without_credit_buffer_full``, and the chain test
       ``dv/cluster/chain::hit_buffer_feeds_compressor`` of the hit buffer
       feeding the compressor from one reset.
   * - CR-2
     - A record with its uncorrectable flag in the middle of an event goes
       from the parser straight to the emitter, which cannot send it before
       the event's header, while the hand-over waits for the records behind
       it. The link hangs.
     - serious
     - Raw records stay in the context and are sent after the clusters.
       Only records past the 64th go from the parser to the emitter.
     - ``cluster_shapes::raw_flag_positions`` and ``raw_stamp_positions``,
       with raw records at every position of events of 1, 64 and 65 records
       while the previous event is being sent.
   * - CR-3
     - An upset in the receiver's read pointer makes a full buffer read as
       empty, so nothing is popped and no credit returns. A flipped mask bit
       lets a later record overwrite a member, which vanishes unflagged.
     - serious
     - Pointers, ownership, emitter and packer control and the field counts
       are triplicated and voted every cycle. Buffers, the context store and
       the seed keys carry parity, and an update never re-encodes a failed
       word. The emitter pads or cuts to the announced count. The word
       types and summary counts of the output are voted on their way through
       the emitter, the packer and the bypass path.
     - ``cluster_upsets::upset_registers``, ``upset_buffers``,
       ``upset_stores``, ``upset_seed_keys`` and ``upset_everything``,
       ``cluster_framing`` (every case), the default runs of
       ``cluster_counts``, and ``dv/cluster/finder::seed_upsets``.
   * - CR-4
     - A 64-record event followed by a 1-record event, repeated, fills both
       contexts while the emitter drains the large one, so the compressor
       takes about 0.52 words per cycle against a target of one.
     - serious
     - The target is one word per cycle for a steady stream of equal events
       and at least one word every two cycles for any mix.
     - ``cluster_targets::throughput_1``, ``throughput_8``,
       ``throughput_32``, ``throughput_64`` and ``throughput_mix_64_1``.
   * - CR-5
     - The summary leaves at hand-over with its error flag clear, and a
       parity failure or an early header is found later. The announced
       field count also left members out.
     - serious
     - The field count is the input record count, because every record
       yields one field. The summary flag covers the errors known at
       hand-over, and later errors are marked by field error bits and empty
       fields.
     - ``cluster_errors::header_cuts_long_event`` (a cut after the summary
       left), ``cluster_upsets::upset_stores`` (store parity failures in late
       fields), and the emitter checker's ``announced_fields`` and
       ``summary_announces_count`` assertions.
   * - CR-6
     - Greedy 3 x 3 windows split lines of four regions along a column, so
       the compression target fails on such a workload.
     - minor
     - The target's workload uses clusters inside a 2 x 2 block of regions.
     - ``cluster_targets::compression``.
   * - CR-7
     - An event of no records is never handed over, because no last record
       is taken.
     - minor
     - Hand-over comes once the summary and every announced record, possibly
       none, are taken.
     - ``cluster_shapes::empty_events``.
   * - CR-8
     - Bypass switched on at a header while the previous event is still
       being sent puts the new header between the old event's payload
       words.
     - minor
     - A header that finds a mode change pending waits until both contexts,
       the emitter and the packer are empty. The summary marks a compressed
       event.
     - ``cluster_modes::bypass_switch`` and ``mode_change_pending``, and
       ``cluster_probe::probe_lost_last_before_mode_change`` for a packer
       word left open by an upset.
   * - CR-9
     - The seed table with member indices is about 5,200 bits per context,
       above the RAM wrappers' threshold.
     - minor
     - Seed keys and masks stay in registers for the parallel compare. The
       records sit in one context store behind the 1R1W RAM wrapper.
     - ``make synth-cluster`` and ``make pnr-cluster``.
   * - CR-10
     - A latency counted from hand-over hides the time that the compressor
       holds an event.
     - minor
     - Latency is counted from the event's last announced record on the
       input.
     - ``cluster_targets::header_latency``.
