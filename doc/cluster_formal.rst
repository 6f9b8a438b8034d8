Cluster compressor formal proofs
================================

Five properties of the cluster compressor are proved in SymbiYosys on
harnesses in ``dv/formal``, one task each (``cluster_*.sby``). The harnesses
read the compressor's units unchanged, in the default build
(``TRIPLICATE=1``), with ``KHB_CLUSTER_PROOF_SIZE`` defined, so a context holds
4 records and the context store has 80 entries. The hit buffer's package is
read at its full size, so the link words and the record format are those of
the product. The harnesses and the environment modules that they share hold
all ghost state and all environment assumptions. ``make formal`` runs these
tasks together with the hit buffer's, and
``python3 dv/formal/run.py --build DIR TASK...`` runs them alone. A task that
fails, is undecided or runs past its time limit fails the target.

Yosys reads each property as an immediate assertion of one expression, with
explicit history registers where it spans cycles. The same property is written
as concurrent SVA in a bound checker, which runs in the compressor tests of
``make test``.

Results
-------

All five are unbounded proofs by k-induction. The run times were measured
on the harnesses and RTL that ship by ``python3 dv/formal/run.py --jobs 1``,
on the 8-core machine beside a layout on six cores.

.. list-table::
   :header-rows: 1
   :widths: 20 44 12 16 8

   * - task
     - property
     - engine
     - result
     - time
   * - ``cluster_record_once``
     - Every record that the finder takes is written once, to a store entry
       that holds no record of the event. That entry is read exactly once, while
       its own context is drained, and returns the word written to the head,
       member or raw field that the emitter forms from it. No other entry is
       read, and the drain ends only after all such entries were read.
     - smtbmc bitwuzla
     - proved, k-induction of length 4
     - 7 s
   * - ``cluster_field_count``
     - Each event that the emitter takes over leaves it as its header, a
       summary that announces the event's count, and exactly that many fields,
       of which only the last carries the last flag.
     - smtbmc yices
     - proved, k-induction of length 2
     - 5 s
   * - ``cluster_event_order``
     - Each word on the event channel of ``out_data`` has the type due next
       from the items that the packer has taken, so a header leaves only after
       the last payload word of the event before it.
     - smtbmc yices
     - proved, k-induction of length 2
     - 9 s
   * - ``cluster_credit``
     - Neither output channel sends a word beyond the credits returned for it.
     - smtbmc boolector
     - proved, k-induction of length 2
     - 1 s
   * - ``cluster_event_bound``
     - An event without overflow records has its last word taken for
       ``out_data`` within n + ⌊n/7⌋ + 12 counted cycles of its hand-over, with
       n its announced field count.
     - smtbmc bitwuzla
     - proved, k-induction of length 2
     - 14 s

Harnesses
---------

``cluster_record_once`` runs on the finder and the emitter. The others run on
the emitter alone (``cluster_field_count``), on the emitter, the packer and the
transmitter (``cluster_event_order`` and ``cluster_event_bound``), or on the
transmitter alone (``cluster_credit``). The receiver, the parser and the
registers are in none of them.

Each task has its own top module, ``khb_cluster_<task>_harness``, whose ports
are the free inputs of the task. The units, their wiring, the free inputs that
they share and the ghosts are placed in the environment modules below, so that
the four tasks without the finder use one copy of each. Every harness holds
reset in the first cycle with ``khb_cluster_proof_reset``, which also gives the
enable under which all facts are checked.

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - module
     - contains
     - used by
   * - ``khb_cluster_proof_reset``
     - reset in the first cycle and the check enable
     - all five harnesses
   * - ``khb_cluster_context_source``
     - contexts and reads in place of the finder, with their assumptions
     - ``khb_cluster_emitter_env``
   * - ``khb_cluster_emitter_env``
     - the context source, the emitter with a free overflow path, and
       ``khb_cluster_field_ghost``
     - ``cluster_field_count``, ``khb_cluster_chain_env``
   * - ``khb_cluster_tx_env``
     - the transmitter with free service words, ``ready`` and credit returns
     - ``cluster_credit``, ``khb_cluster_chain_env``
   * - ``khb_cluster_chain_env``
     - the emitter environment, the packer with an idle bypass path, the
       transmitter environment and ``khb_cluster_word_ghost``
     - ``cluster_event_order``, ``cluster_event_bound``

The ``ROLE`` parameter of the emitter and chain environments is passed to the
ghosts. With 2 (``cluster_field_count`` and ``cluster_event_order``) their
facts are asserted, and with 1 (``cluster_event_bound``) they are assumed.

Where the finder is left out, ``khb_cluster_context_source`` plays it. A
context can be offered in any cycle with any descriptor, and seed and store
reads return free values one cycle after the request, held until the next
read as the finder holds them. The offered header must have the HEADER type,
and a summary that was seen must have the SUMMARY type, because the finder
stores only words taken as such. ``cluster_record_once`` asserts this of the
real finder.
The overflow path, the ready of the field bus (where the packer is left out),
the transmitter's ``ready``, the service words and both credit returns are
free inputs in all harnesses. The bypass path is idle, so all events are
compressed.

``khb_cluster_field_ghost`` follows the field bus. It keeps the announced
count of each event taken over (the input summary's ``record_count``, or zero
when no summary arrived) and checks each item against the header, summary or
field that is due. ``khb_cluster_word_ghost`` follows the packer. From each
item taken it derives the word types due on the link, one for a whole word
and one for each 62 bits of fields, with the last field of an event ending a
partial word. Both also assert how the emitter's queue, stage and walk, and
the packer's queue and fill level, hold the items and words still due, which
makes the properties inductive. The packer's open flag must be set exactly
when the field ghost has seen the first field of the current event, so the
field ghost gives that state to the word ghost.

``cluster_record_once`` follows one store entry, chosen freely for the whole
trace. The fill requests are free within the parser's rules: one event at a
time, its summary before its records, no record past the announced count or
the context's capacity, and the last flag on the request that completes the
context. The harness asserts that each record taken is written two cycles
later, and it proves with the property that each context's record count equals
its seeds, its mask bits and its raw records, that the emitter's walk has read
just the entries that lie before its position, and that the emitter reads
as many fields from the context as the walk has passed.

``cluster_credit`` counts the credits held as the link sees them. A return
while ``ready`` is high adds one, a word on ``out_data`` uses one in the cycle
before it appears, and the count stops at 8 unless a word of that channel is
taken in the same cycle.

``cluster_event_bound`` follows one event taken over without the overflow
flag, and no further event is taken over while it is followed, because later
events queue behind it. A counted cycle has ``ready`` high and a nonzero event
credit. The harness assumes the facts that ``cluster_event_order`` proves in
the same environment. It proves that the counted cycles so far plus the work
left never exceed the bound. The work left is the items still to pass the field
bus, the words in the packer, one word for the last field of each event, a
cycle for an empty packer queue and up to two for an empty emitter queue, and
one seventh of that for the service channel's share. A base of 12 is the
smallest for which the induction closes (11 fails). The bound counts from the
hand-over cycle up to the cycle in which the transmitter takes the last word,
which is on ``out_data`` one cycle later.

Simulation checkers
-------------------

Each property also runs as concurrent SVA in the top-level tests of the
compressor, in both builds, with all checkers bound. The case
``cluster_probe::probe_lost_last_before_mode_change`` sets
``upset_in_flight`` in the emitter, packer and link checkers, so the twins of
``cluster_field_count``, ``cluster_event_order`` and ``cluster_event_bound``
are off from its upset to the next reset.

.. list-table::
   :header-rows: 1
   :widths: 20 28 18 34

   * - task
     - checker
     - bound to
     - assertions
   * - ``cluster_record_once``
     - ``khb_cluster_record_checker``
     - ``khb_cluster_top``
     - ``fill_request_in_event``, ``record_written``, ``entry_written_once``,
       ``entry_read_once``, ``entry_read_as_written``, ``every_entry_read``
   * - ``cluster_field_count``
     - ``khb_cluster_emitter_checker``
     - ``khb_cluster_emitter``
     - ``events_ahead_bounded``, ``header_after_handover``,
       ``summary_marked``, ``summary_announces_count``, ``announced_fields``
   * - ``cluster_event_order``
     - ``khb_cluster_link_checker``
     - ``khb_cluster_top``
     - ``words_bounded``, ``word_due_on_link``, ``whole_word_between_events``
   * - ``cluster_credit``
     - ``khb_cluster_tx_checker``
     - ``khb_cluster_tx``
     - ``words_within_held_credits``
   * - ``cluster_event_bound``
     - ``khb_cluster_link_checker``
     - ``khb_cluster_top``
     - ``events_bounded``, ``event_within_bound``

The checkers follow all store entries and all events at the full size, and
the link checker also takes the bypass path into account, whose words are
due as they come. Its bound applies to each event taken over without the
overflow flag, also while later events are taken over. The record checker
asserts the parser's rules that the proof assumes (``fill_request_in_event``).
Upsets need two exceptions there. A context is left out while one of its live
seed keys fails its parity check, because a flipped mask bit can send a record
over a member or leave a member unread, and such a context is sent with the
error bit. A store word is not compared when its parity differs from that of
the word written.

Planted faults
--------------

Each task was run once against a planted one-line fault in a scratch copy of
the RTL. Each proof then failed in its induction step. The same copy was also
run from reset with the induction facts turned into cover statements, and
that run failed on the property itself at the step given. These runs were
made before the harnesses shared their environment modules. On the shared
modules, the faults of ``cluster_field_count`` and ``cluster_event_bound``
were run again, and both proofs failed in their induction step, and from reset
on the same property at the same step, with the induction facts left out. Once
the finder kept the announced count of each context in a voted register, which
``cluster_record_once`` now reads in place of the held summary word, the fault
of that task was run again, and the proof failed in its induction step on the
count of listed records.

.. list-table::
   :header-rows: 1
   :widths: 20 46 34

   * - task
     - planted fault
     - failed assertion
   * - ``cluster_record_once``
     - the finder forwards no join of the record ahead, so two records can
       take the same member position
     - record written to an entry that holds one, step 7
   * - ``cluster_field_count``
     - the emitter counts the announced count as reached only once it is
       passed
     - header due after a summary of count zero, a field found, step 4
   * - ``cluster_event_order``
     - a header taken over while a field is in the emitter's stage is written
       to the place of that field
     - whole word where a field is due, step 4
   * - ``cluster_credit``
     - the transmitter never drops a credit returned at 8
     - event word without a credit held, step 19
   * - ``cluster_event_bound``
     - the service channel wins whenever it is eligible
     - event within its bound, step 15

The simulation checkers were run once each against a planted fault in a
scratch copy, on one case of the default build, with all other assertions of
the compressor's checkers turned into cover properties. Each case stopped on
the assertion named here.

.. list-table::
   :header-rows: 1
   :widths: 46 24 30

   * - planted fault
     - case
     - failed assertion
   * - all raw records of a context are written to its first raw entry
     - ``cluster_shapes::mixed_stamps``
     - ``entry_written_once``
   * - the emitter counts the announced count as reached only once it is
       passed
     - ``cluster_shapes::empty_events``
     - ``header_after_handover``
   * - a header taken over while a field is in the emitter's stage is written
       to the place of that field
     - ``cluster_random::random_mix_amber``
     - ``whole_word_between_events``
   * - the event channel is eligible without a credit
     - ``cluster_flow::random_credit_return``
     - ``words_within_held_credits``
   * - the service channel wins whenever it is eligible
     - ``cluster_targets::service_wait``
     - ``event_within_bound``

The finder fault of ``cluster_record_once`` was also run on
``cluster_shapes::duplicate_positions``. The second join of the same member position flips
the seed's parity a second time, so the record checker leaves that context out
as an upset one, and the case failed on its comparison with the model. The
credit fault of ``cluster_credit`` stops ``cluster_flow::credits_past_eight`` on the model's
CREDIT_ERRORS count before a ninth word is sent, so a fault that sends without
any credit was used instead.

What the proofs leave out
-------------------------

- The receiver, the parser, the registers and the bypass path are in no
  proof. The parser's rules for fill requests are assumed by
  ``cluster_record_once`` and asserted in simulation only.
- The clustering rule, the bits of each field and their place in the payload
  words are not proved. The proofs cover which entries are read, how many
  fields an event has, the word types and their order.
- ``cluster_record_once`` ends at the field that the emitter forms from the
  store read. Its way to the output link is covered by ``cluster_field_count``
  and ``cluster_event_order`` as a count and a word type only.
- No upset is injected. The copies of each triplicated register stay equal.
- The bound leaves out events with overflow records, whose fields wait for
  the input, and the time before the hand-over.
- Contexts of 64 records are not proved. The finder and the emitter depend on
  the context size through widths and the store layout.
