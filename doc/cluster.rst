Koshiki-HB cluster compressor specification
===========================================

The cluster compressor sits between the output link of the hit buffer and the
serializer. It receives the two-channel link, passes service words through,
and replaces the record words of every event by a packed stream of cluster
fields. Neighbouring region records of one crossing are grouped around a seed,
so that a cluster of up to nine records costs one position and one mask. It
works behind any sender of the hit buffer's link protocol and event format, and
builds, tests and lays out without the hit buffer.

This document states what is seen at the ports and in the registers of
``khb_cluster_top``. It is the reference for the testbench and its model. The
link words, the record format and the event format are those of the hit
buffer's interface specification (Output link, Event words, Record format),
which this document does not repeat.

.. code-block:: text

    in link (64 bit, 2 channels) --> receiver (8 + 8 words, parity)
    in_ready ------------------------>   |  service words ------------------------.
                                         v                                         |
                                    parser --> finder (2 contexts: seed keys in    |
                                      |  \              registers, context store)  |
                                      |   \ overflow              |                v
                                      |    `-------> emitter <----'          transmitter --> out link
                                      | bypass          |                    (8 + 8 credits) ready
                                      `-------------> packer (62-bit payloads) ----^
    APB --> registers (control, status, counters)

Ports
-----

The block has one clock (``clk``, 320 MHz) and one synchronous active-low reset
(``rst_n``). The parameter ``TRIPLICATE`` (default 1) selects three voted
copies of every protected register, or one.

================== ===== ======= ===========================================================
port               dir   width   function and timing
================== ===== ======= ===========================================================
clk                in    1       clock, 320 MHz
rst_n              in    1       synchronous reset, active low
in_ready           in    1       ready of the sender on the input link
in_valid           in    1       a word is on ``in_data``
in_channel         in    1       0 event channel, 1 service channel, valid with ``in_valid``
in_data            in    64      input word, valid with ``in_valid``
in_credit_event    out   1       one event-channel credit granted to the sender, registered
in_credit_service  out   1       one service-channel credit granted to the sender, registered
ready              out   1       compressor ready, registered
out_valid          out   1       a word is on ``out_data``, registered
out_channel        out   1       0 event channel, 1 service channel, valid with ``out_valid``
out_data           out   64      output word, valid with ``out_valid``
out_credit_event   in    1       receiver returns one event-channel credit in this cycle
out_credit_service in    1       receiver returns one service-channel credit in this cycle
psel               in    1       APB select
penable            in    1       APB enable
pwrite             in    1       APB write
paddr              in    12      APB byte address, 32-bit aligned
pwdata             in    32      APB write data
prdata             out   32      APB read data, valid when the transfer completes
pready             out   1       APB ready, high in every cycle outside reset
pslverr            out   1       APB error, valid when the transfer completes
================== ===== ======= ===========================================================

Reset
-----

Every control register is in ``rst_n``. Buffer and store words that are always
written before they are read are not reset.

================= ==================================================
output            during reset
================= ==================================================
ready             low
in_credit_event   low
in_credit_service low
out_valid         low (``out_channel`` and ``out_data`` are not defined)
pready            low, so no APB transfer completes
pslverr           low
prdata            not defined
================= ==================================================

``ready`` stays low in the first cycle after reset and is high from the second
cycle on. An APB transfer may complete in the first cycle after reset. The
output credit counters are zero after reset, and the receiver holds no word and
has granted no credit. A reset in mid-traffic drops every buffered word, every
context and every word not yet on ``out_data``, without a count. The sender on
the input link must zero its credits when the compressor is reset, which the
hit buffer does when it is reset together with the compressor. A reset of the
compressor alone while the sender keeps its credits is a protocol error of the
sender. Its extra words are dropped and counted as described under Input link.

Input link
----------

The compressor is the receiver of the input link and keeps an 8-word buffer
for each channel, every word stored with one even parity bit.

* Credits are granted only while ``in_ready`` is high. The receiver starts in
  the cycle after it first sees ``in_ready`` high after reset, or after
  ``in_ready`` was low. From then on it grants at most one credit per channel
  per cycle, as long as the credits that it has granted and that have not been
  used, plus the words in the buffer of that channel, are fewer than 8. With
  empty buffers each channel therefore gets its 8 credits in the 8 cycles after
  the first cycle with ``in_ready`` high.
* A word that leaves the buffer frees its place, and the receiver then grants
  one credit for it, at the earliest two cycles later. Credits are never
  granted ahead of free places.
* A word that arrives while ``in_ready`` is high uses one credit of its
  channel. The sender holds a credit from the cycle after its pulse, so a word
  that arrives in the cycle of the pulse that granted its only credit has no
  credit. A word that arrives while the sender holds no credit of that channel
  (as the receiver counts them) is dropped, counted in OVERFLOW_ERRORS and sets
  STATUS bit 1. The buffer therefore never overflows.
* A word that arrives while ``in_ready`` is low is dropped without a count.
* In the first cycle in which ``in_ready`` is low, the receiver drops every
  buffered word without a count, forgets every credit granted, and the parser
  closes the open event as described under Cut events. A credit pulse in a
  cycle with ``in_ready`` low is void on both sides. When ``in_ready`` rises
  again, credits are granted as after reset.

Output link
-----------

The output link follows the hit buffer's output link rules. Each channel has
a credit counter from 0 to 8, zero after reset. A credit returned while
``ready`` is low is ignored. A credit returned while the counter holds 8 is
dropped, counted in CREDIT_ERRORS and sets STATUS bit 2, unless a word of that
channel is chosen in the same cycle, with the word on ``out_data`` in the next
cycle. Then the return is kept. A word uses one credit, and no word is sent on
a channel whose counter is zero. A channel is eligible in a cycle when
``ready`` is high and it has a word and a credit. The choice is made in the
cycle before the word is on ``out_data``, with the eligibility of that cycle,
and a credit returned in cycle n counts from cycle n+1. When both are
eligible the event channel goes first, except that the service word is sent
when both channels were eligible in each of the previous seven cycles and the
event channel won all of them. At most one word is sent per cycle, and words of
one channel are never reordered.

Service words
-------------

Service words take their own path from the receiver's service buffer to the
transmitter and never wait for event words, except for the link arbitration
above. They leave in arrival order and unchanged. A word of the service channel
whose type is not SERVICE is dropped and counted in FORMAT_ERRORS. A service
word that fails its parity check is dropped and counted in PARITY_ERRORS
alone, whatever its type bits read. Only
words that arrive on the service channel are sent on it.

Events
------

An event on the input is a header, a summary and the number of record words
that the summary announces in ``record_count``. The parser takes the words of
the event channel one at a time in arrival order.

Records
~~~~~~~

Every record word of an event is one record. The stamp offset of a record is
(stamp − T) mod 512, with T the header's ``crossing``, and it lies in the
window when it is less than W = ``window_less_one`` + 1. A record is raw when
the record word's uncorrectable bit is set, when its stamp lies outside the
window or when the word failed its parity check in the receiver. Every other
record is clustered.

The first 64 records of an event (clustered and raw) go to a context. Records
past the 64th are overflow records.

Cluster rule
~~~~~~~~~~~~

A record's position is its column c (the record word's ``column``) and its
region address r. Two positions are neighbours when the columns differ by at
most one and the regions differ by at most one and they are not the same
position. Neither columns nor regions wrap.

The clustered records of one event are decided one at a time in arrival order.
A seed owns its own position and the eight neighbour positions around it, and
each neighbour position can hold one member. A record joins the oldest seed of
its event that has the same stamp offset, has the record's position as a
neighbour position and has no member at that position yet. Otherwise the
record becomes a new seed, the youngest. The decision depends only on the
clustered records that came before it in the same event, so a record at the
position of an existing seed, or at a position already taken in every seed
around it, becomes a seed of its own.

The neighbour position of a member is a bit of the seed's 8-bit mask. With
dc = member column − seed column and dr = member region − seed region:

===== ===== ===== ===== ===== ===== ===== ===== =====
bit   0     1     2     3     4     5     6     7
===== ===== ===== ===== ===== ===== ===== ===== =====
dc    −1    −1    −1    0     0     +1    +1    +1
dr    −1    0     +1    −1    +1    −1    0     +1
===== ===== ===== ===== ===== ===== ===== ===== =====

Mask order is ascending bit number.

Compressed event
~~~~~~~~~~~~~~~~

A compressed event is the header word unchanged, the summary word, and then
the payload words of its fields. Every record that the summary announces yields
exactly one field, so the field count is ``record_count``. The fields of an
event are sent in this order:

#. the clusters, seed by seed from the oldest, each as its head field followed
   by one member field per mask bit in mask order,
#. the raw fields of the context, in arrival order,
#. the overflow records, in arrival order, each as a head field with mask 0,
   or as a raw field when the record is raw,
#. empty fields, one for every announced record that was not sent before.

The summary is the input summary with two reserved bits set.

======== ============ ===============================================================
bits     field        contents
======== ============ ===============================================================
50       compressed   1 for a compressed event
49       error        an error of the event was known when the summary was formed
======== ============ ===============================================================

The compressor writes both bits whatever the input carried there. Every other
bit is as received, ``record_count`` included. The summary is
formed when the context passes to the emitter, and its error bit is set when,
by then, the header or summary failed its parity check, a record word of the
event failed its parity check, or the event was cut. An event that is cut
before its summary arrives is sent as its header and a summary formed by the
compressor: type SUMMARY, the tag of the header, ``compressed`` and ``error``
set and every other bit zero, so it has no fields.

Fields
~~~~~~

Every field starts with a 2-bit kind and an error bit. Bit 0 of a field is the
first bit sent. ToT values follow the head and member fields for every pixel
whose hit-map bit is set, lowest pixel first, four bits each. The ToT of a pixel
without a hit is not carried and is read back as zero.

====== ===== ================================
kind   value field
====== ===== ================================
EMPTY  0     announced record that was not sent
HEAD   1     seed of a cluster
MEMBER 2     member of the cluster before it
RAW    3     record sent whole
====== ===== ================================

Head field, 32 bits and 4 per hit pixel:

====== ============ ================================================
bits   field        contents
====== ============ ================================================
1:0    kind         1
2      error        the stored record or seed failed its parity check
4:3    offset       stamp offset of the seed, 0 to W − 1
8:5    column       column of the seed
19:9   region       region address of the seed
27:20  mask         one bit per member, in the table above
31:28  hit_map      hit map of the seed
32 on  tot          ToT of each hit pixel of the seed
====== ============ ================================================

Member field, 7 bits and 4 per hit pixel:

====== ============ ================================================
bits   field        contents
====== ============ ================================================
1:0    kind         2
2      error        the stored record failed its parity check, or it does not lie at the position that the mask gives
6:3    hit_map      hit map of the member
7 on   tot          ToT of each hit pixel of the member
====== ============ ================================================

A member has the stamp offset of its seed, and its column and region are those
of the seed plus dc and dr of its mask bit.

Raw field, 48 bits:

====== ============== ================================================
bits   field          contents
====== ============== ================================================
1:0    kind           3
2      error          the word failed its parity check in the receiver or in the store
3      uncorrectable  the record word's uncorrectable bit as received
7:4    column         the record word's column
47:8   record         the 40-bit record as received
====== ============== ================================================

Empty field, 3 bits:

====== ============ ================================================
bits   field        contents
====== ============ ================================================
1:0    kind         0
2      error        the record had been taken and could not be sent
====== ============ ================================================

An empty field with its error bit clear stands for a record that never arrived.
The error bit is set when the compressor fills the field count for a record that
it had taken, which only an upset of its state can cause.

Payload words
~~~~~~~~~~~~~

The fields of an event form one bit stream, each field placed after the one
before it with nothing in between. Payload word k of the event carries the
stream's bits 62k to 62k+61 in its bits 61:0, and its bits 63:62 are 00
(RECORD). A field can therefore continue in the next word. The last payload
word of an event is padded with zeros, and the next event starts with its
header. An event with no fields has no payload words. The number of payload
words is the stream length in bits divided by 62 and rounded up.

A receiver finds event boundaries from the word types alone and reads
``record_count`` fields from the payload words. Zero padding reads as empty
fields, so a receiver stops at the announced count.

Contexts and hand-over
~~~~~~~~~~~~~~~~~~~~~~

Two contexts hold the records of two events. One is filled while the emitter
drains the other. A context is handed over to the emitter once its event's
summary and every announced record (possibly none), or its 64th record, have
been taken, or its event was cut, and the emitter is free. The header and
summary of an event leave first, then its fields at one per cycle at most.

A header that finds no free context waits in the receiver, so the input stalls
and credits are not returned until a context is free. The overflow records of
an event wait in the receiver until the emitter has sent every field of the
event's context, and then pass at one per cycle. Records of the next event are
behind them in the receiver.

Cut events
~~~~~~~~~~

An event is cut when a header arrives while it still expects its summary or
records, or when ``in_ready`` falls. The header case counts one FORMAT_ERRORS,
and the fall of ``in_ready`` counts none. The records that arrived are sent
as usual, and every announced record that did not arrive becomes an empty field
with its error bit clear. A context that was handed over before the cut (an
event of more than 64 records) keeps the summary that left with it, and only
its missing overflow records become empty fields.

Bypass
~~~~~~

In bypass mode every event passes word for word: header, summary unchanged and
record words unchanged, in arrival order. The format checks below still drop
and count words that do not fit the framing, but no word is added, so a cut
event is sent as it came. A record word that failed its parity check is sent
with its uncorrectable bit (61) set, and a header or summary that failed its
parity check is sent unchanged. Each is counted in PARITY_ERRORS.

Mode change
~~~~~~~~~~~

CONTROL bit 0 selects compressed (1) or bypass (0) mode. The parser applies a
new value when it reaches a header. A header that reaches the parser while the
requested mode differs from the mode in force waits in the receiver until both
contexts, the emitter and the packer are empty, and is then sent in the new
mode. A header that is still in the receiver when the CONTROL write completes
is in either mode, and every header that arrives after the write is in the new
mode. The packer counts as empty when its word queue is empty, even while it
holds part of a payload word, so a word left open by a lost last flag
does not hold the change. The next header then closes that word. The mode in force is STATUS bit 6 and a
pending change is STATUS bit 7. Events therefore never interleave across a mode
change.

Errors
------

==================================================== =================================================================
condition                                            outcome
==================================================== =================================================================
record word while no event is open, before the       dropped, FORMAT_ERRORS
summary, or past the announced count
header while the open event still expects words      open event cut as under Cut events, FORMAT_ERRORS, new event opened
summary without a header, or a second summary        dropped, FORMAT_ERRORS
SERVICE word on the event channel                    dropped, FORMAT_ERRORS
non-SERVICE word on the service channel              dropped, FORMAT_ERRORS
word while the sender holds no credit of its channel dropped, OVERFLOW_ERRORS, STATUS bit 1
word while ``in_ready`` is low                       dropped, no count
event record word fails its receiver parity check    raw field with its error bit, summary error bit if not yet formed, PARITY_ERRORS
header or summary fails its receiver parity check    taken by its type as read, summary error bit, PARITY_ERRORS
service word fails its receiver parity check         dropped, PARITY_ERRORS
stored record fails its parity check when sent       field sent with its error bit, PARITY_ERRORS
seed key fails its parity check when sent            head field sent with its error bit, PARITY_ERRORS
member not at the position its mask bit gives        member field sent with its error bit
fields of a context short of its records             empty fields with their error bit, EMPTY_FIELDS
output credit returned past 8                        dropped, CREDIT_ERRORS, STATUS bit 2
unmapped address, RO write, value out of range       PSLVERR, no change
==================================================== =================================================================

A record word that failed its receiver parity check counts once in
PARITY_ERRORS, also when it is stored and later sent as a raw field. A head
field whose seed key and stored record both fail counts two. A word
that fails its parity check is never re-encoded. A stored word and a
seed key keep their failed check through later updates, so the error reaches
the field. The emitter counts the fields that it sends against the announced
count and pads with empty fields or stops at the count, so the output of an
event always holds exactly the announced number of fields, whatever the input
did and whatever a single upset did to the compressor's state in the default
build. In the lite build the announced and sent counts are single registers.
An upset of one of them there can end an event short, or pad it with empty
fields until the sent count wraps at 512, and only the other events of the
stream are then sent as specified.

Protection
----------

In the default build every register whose value outlives one event is
triplicated and reloads the majority of its copies in every cycle. These are
the configuration, the ``ready`` flag, the credit counters of both links and
the transmitter's arbitration count, the receiver pointers and counts, the
parser's framing, request control and mode, the context ownership, counts, flags and
announced counts, and the emitter and packer control with the announced and sent field
counts. A cycle in which any copy differs from the others counts one
VOTE_DISAGREEMENTS. The receiver buffers, the context store and the seed keys
carry even parity.

The framing of the output is triplicated as well. The type bits of every
event word are held in voted registers from the unit that knows them up to the
packer's output, and so are the whole, last and length bits of every field in
the emitter's field queue and the ``record_count`` of every summary in the
field and word queues. A header or summary takes its type from the request or
queue item that carries it, never from the word held, and the packer gives
every payload word that it builds the RECORD type. In bypass mode a summary
takes its ``record_count`` from the parser's voted announced count. In
compressed mode the parser passes that count with the summary to the finder,
the finder keeps it in a voted count of the context, and the emitter loads it
at the hand-over into its voted announced count. A single upset
behind the receiver buffers, other than in the transmitter's output word
register, therefore cannot turn a payload word into a header or summary, or
the reverse, and every compressed event still holds exactly the number of
fields that its summary announces.

The data bits of the words and fields in flight between the units carry no
parity, so an upset in them is sent unflagged. These are the word and record
held in the parser's request, the header and summary words held in a context,
the finder's compare and write stages with their valid bits, the emitter's
summary register, overflow record register and seed position, the data of the
emitter's field queue and of the packer's word queue, and the packer's partial
payload word. Note that the kind and hit map of a field are data bits. An
upset in them changes the length that a receiver reads for that field, so it
can misread the later fields of the same event, but it still finds the event
boundaries and reads the next event correctly.

The STATUS bits, the counters and the output word register are single
registers. With ``TRIPLICATE`` set to 0 there is one copy of each and
VOTE_DISAGREEMENTS stays zero.

Registers
---------

The registers are 32 bits wide at 12-bit byte addresses. Counters are 16 bits,
saturate at 65,535, read as zero-extended 32-bit values and are cleared by any
write. A read of an unmapped address, a write to a read-only register and a
write of an out-of-range value complete with PSLVERR and change nothing. An
address whose bits 1:0 are not zero is unmapped. A write to STATUS never
completes with PSLVERR, and its RO bits ignore the written value. Every
transfer completes in its access cycle.

========= ====================== ====== =========== ============================================
address   name                   access reset       contents
========= ====================== ====== =========== ============================================
0x000     ID                     RO     0x4B484301  block identifier
0x004     STATUS                 RO/W1C 0           see below
0x008     CONTROL                RW     1           bit 0 compress (1) or bypass (0), bits 31:1 must be zero
0x040     EVENTS                 count  0           header words sent on ``out_data``
0x044     RECORDS_IN             count  0           record words taken into an event
0x048     CLUSTERS               count  0           head fields formed, overflow heads included
0x04C     RAW_FIELDS             count  0           raw fields formed
0x050     OVERFLOW_RECORDS       count  0           records past the context's 64, in compressed mode
0x054     EMPTY_FIELDS           count  0           empty fields formed
0x058     PAYLOAD_WORDS          count  0           RECORD-type words sent on the event channel
0x05C     FORMAT_ERRORS          count  0           words dropped by the format checks, and cuts by a header
0x060     OVERFLOW_ERRORS        count  0           words that arrived without a credit
0x064     PARITY_ERRORS          count  0           failed parity checks of words and seed keys
0x068     CREDIT_ERRORS          count  0           output credits returned past 8
0x06C     VOTE_DISAGREEMENTS     count  0           cycles in which a triplicated register's copies differ
========= ====================== ====== =========== ============================================

STATUS bits:

===== ====== ===================================================
bit   access contents
===== ====== ===================================================
0     RO     ``ready``
1     W1C    overflow error seen
2     W1C    credit error seen
3     W1C    format error seen
4     W1C    parity error seen
5     RO     receiver started (credits are being granted), one cycle after ``in_ready``
6     RO     compressed mode in force
7     RO     mode change pending
===== ====== ===================================================

Events that meet in one cycle add their number to a counter. RECORDS_IN counts
in both modes, and PAYLOAD_WORDS counts the record words of bypassed events
too.

Requests that meet
------------------

================================================== ================================================================
requests                                           outcome
================================================== ================================================================
hand-over and filling of the next event            the next event fills the other context while the first is sent
header with both contexts held                     the header waits in the receiver until a context is free
overflow records and emission of their context     the overflow records wait until the context's last field, then follow it
service and event words for the link               event first, service at least one word in eight
credit return and word on one channel              both counted, so a return at a count of 8 is kept when a word of that channel is chosen in the same cycle, the word on ``out_data`` in the next cycle
word and fall of ``in_ready`` in one cycle         the word is dropped without a count
CONTROL write and a header in one cycle            the header is in either mode, and the order is free
CONTROL write while a header waits in the receiver the header is in either mode
cut of a waiting event past 64 records             the summary error bit may be set or clear, and the order is free
fall of ``in_ready`` while a word waits            the waiting word is dropped without a count, so a waiting header opens no event and a waiting overflow record becomes an empty field with its error bit clear
counter written while counting                     free, the counter holds zero or the amount of that cycle
W1C write and a new error in one cycle             the bit stays set
================================================== ================================================================

Targets
-------

The figures are measured at the ports by ``make test``.

=============== ====================================================================================
target          figure
=============== ====================================================================================
throughput      with the output link free, one input word per cycle for a steady stream of events of equal size from 1 to 64 records, and at least one input word every two cycles for any mix of 1 to 64 records
latency         the header of an event is on ``out_data`` within 8 cycles after its last announced record (or its summary, for an event of no records) is on ``in_data``, when the event was sent into an empty receiver without waiting for a credit, the output link has credit and no earlier event is being sent
compression     on the workload below, the payload words of the output are at most half the record words of the input
service         a service word is on ``out_data`` at most 64 cycles after it is on ``in_data``, with the event channel saturated
lossless        every record of a well-formed event is recovered exactly from its fields, except the ToT values of pixels without a hit
=============== ====================================================================================

A steady stream is met when, after the first two events, the sender never
waits for a credit. The compression workload is the hit buffer's loss traffic
(4 records per crossing, latency 500, a trigger every 40 crossings, window 4)
with hits grouped into clusters of 1 to 4 regions inside a 2 x 2 block of
regions (mean 2), and two hit pixels per region on average.

Test access
-----------

Tests can deposit upsets in the storage arrays and register copies below
``khb_cluster_top``. The triplicated registers are instances of
``khb_tmr_reg``, whose ``copy`` array holds copy 0 to 2 (copy 0 alone without
``TRIPLICATE``), and an upset copy is rewritten from the majority at the next
edge.

===================================================== ========================================
path below khb_cluster_top                            contents
===================================================== ========================================
u_rx.event_buffer[i]                                  {parity (1), word (64)}, place i of 8
u_rx.service_buffer[i]                                {parity (1), word (64)}, place i of 8
u_rx.u_event_state.copy[i]                            {write place (3), read place (3), words (4), credits granted and not used (4)} of the event buffer
u_rx.u_service_state.copy[i]                          {write place (3), read place (3), words (4), credits granted and not used (4)} of the service buffer
u_rx.u_grant.copy[i]                                  {started, ``in_credit_service``, ``in_credit_event``}
u_finder.u_store.memory[address]                      ``store_word_t`` {parity, uncorrectable, column (4), record (40)}
u_finder.seed_table[context][seed]                    ``seed_t`` {parity, offset (2), column (4), region (11), mask (8)}
u_finder.u_ownership.copy[i]                          {older context, state of context 1 (2), state of context 0 (2)}, with states free (0), filling (1), complete (2) and draining (3)
u_finder.u_counts.copy[i]                             {context 1, context 0}, each {records (7), seeds (7), raws (7)}
u_finder.u_flags.copy[i]                              {context 1, context 0}, each {summary_seen, error, overflow}
u_finder.header_word[context]                         header word of the context (64), without protection, whose type bits are not sent
u_finder.summary_word[context]                        summary word of the context (64), without protection, whose type bits and ``record_count`` are not sent
u_finder.u_announced.copy[i]                          {context 1, context 0}, each the ``record_count`` (9) of the context's summary, zero until the summary is taken
u_parser.u_frame.copy[i]                              {state (3), announced (9), taken (9), crossing (9), window_less_one (2)}, with states idle (0), summary expected (1), records expected (2), overflow records expected (3), close to the finder due (4) and close on the overflow path due (5)
u_parser.u_request.copy[i]                            {valid, target (2), op (2), last, overflow, close} of the parser's output request, with targets finder (0), overflow path (1) and bypass (2), and op as ``fill_op_e``
u_parser.u_mode.copy[i]                               compressed mode in force
u_emitter.u_walk.copy[i]                              {phase (2), context, reading, overflow open, in members, fresh mask, remaining mask (8), current seed (6), next seed (7), next raw (7)}, with phases idle (0), summary (1), walk (2) and overflow drain (3)
u_emitter.u_tally.copy[i]                             {announced (9), sent (9), context fields (9), records (7), seeds (7), raws (7)} of the event being sent
u_emitter.u_stage.copy[i]                             {valid, item (3), last, error, mask bit (3)} of the field whose store read is in flight, with items head (0), member (1), raw (2), overflow (3) and empty (4)
u_emitter.u_queue.copy[i]                             {write place (2), read place (2), count (2)} of the 3-entry field queue
u_emitter.u_frames.copy[i]                            {place 2, place 1, place 0} of the field queue, each {whole, last, length (6), word type (2), record count (9)}, with the record count zero except in a summary and the word type RECORD in a field
u_emitter.storage[i]                                  bits 61:0 of the field, header or summary at place i of the field queue, without protection (the record count bits of a summary are not used)
u_packer.u_control.copy[i]                            {event open, bits held in the payload word (6)}
u_packer.u_queue.copy[i]                              {write place (2), read place (2), count (3)} of the 4-entry word queue
u_packer.u_types.copy[i]                              {place 3, place 2, place 1, place 0} of the word queue, each {word type (2), record count (9)}, with the record count zero except in a summary
u_packer.storage[i]                                   bits 61:0 of the word at place i of the word queue, without protection (the record count bits of a summary are not used)
u_tx.u_event_credit.copy[i]                           event-channel output credits (4), 0 to 8
u_tx.u_service_credit.copy[i]                         service-channel output credits (4), 0 to 8
u_tx.u_event_run.copy[i]                              event words sent in a row with both channels eligible (3)
u_regs.u_control.copy[i]                              CONTROL bit 0
u_regs.u_ready.copy[i]                                ``ready``
===================================================== ========================================

A store address is context × 640 + seed × 9 + position for the records of
clusters, with position 8 for the seed itself and 0 to 7 for its members in
mask bit order, and context × 640 + 576 + n for the n-th raw record.
