Koshiki-HB interface specification
==================================

Koshiki-HB buffers hit records from 16 pixel columns for the trigger latency
and sends the records of every triggered window of crossings as one event on a
64-bit output link. Records are held in four SECDED-protected banks of 1,024
entries. A 512-slot crossing index keeps one list of records per crossing and
bank, and triplicated pointers mark the current, the newest closed and the
oldest unreleased crossing. Configuration, counters and status are reached over
APB, and register readback and upset reports share the output link with the
event data on a second virtual channel.

This document states what is seen at the ports and in the registers of
``khb_top``. It is the reference for the testbench and its model. The sizes are
those of the package ``khb_pkg`` in the default build.

.. code-block:: text

    column_valid/record[16] --> ingress (16 x 4-entry FIFO) --> admission
    column_credit[16]       <--'                                  |  quota, reserve,
                                                                  |  pool, threshold
                                                                  v
    trigger_valid/tag --> trigger queue (32)      crossing index (512 slots)
                               |                    ^        ^        ^
                               v                    |        |        |
                          crossing reader ----------+     release     |
                               |         \                 |          |
                               |          4 banks (data, link, free list)
                               v
                          event buffer (256 records, 128 runs)
                               |
                          event builder --> event channel   -.
                                                              >-- output --> out_valid
    APB --> registers --> service ------> service channel   -'     (64 bit)  out_channel
                                                                             out_data

Clock, crossings and pointers
-----------------------------

The block has one clock (``clk``, 320 MHz) and one synchronous active-low reset
(``rst_n``). A bunch crossing lasts eight cycles, numbered phase 0 to 7. Phase 0
is the cycle in which the ``crossing`` output changes. The first cycle with
``rst_n`` high is phase 0 of crossing 0.

Three pointers into the 512 crossing slots are kept. Crossing numbers are 9
bits wide and wrap at 512.

========== =============== ==================================================
pointer    after reset     meaning
========== =============== ==================================================
write      0               current crossing, driven on ``crossing``
trigger    511             newest closed crossing
expiry     511             oldest crossing not yet released
========== =============== ==================================================

The pointers move on the clock edge that starts phase 0. The write pointer
advances by one at every boundary. The trigger pointer follows the latency L.
With D = write − trigger (mod 512) taken before the edge and L the latency that
comes into force at that edge, the trigger pointer holds when D < L, advances by
one when D = L and advances by two when D > L. After a change of latency the
trigger pointer therefore slews toward its new place and never jumps, and no
crossing is reopened. After reset the trigger pointer stays at 511 until the
boundary that starts crossing L. The expiry pointer advances by one for every released
crossing and never passes the trigger pointer.

Crossings are compared by their offset from the expiry pointer,
off(x) = x − expiry (mod 512). A crossing s is open when
off(trigger) < off(s) ≤ off(write), that is one of the crossings after the
trigger pointer up to and including the write pointer. In steady state the
trigger pointer is write − L, so a record stamped s is accepted up to crossing
s + L − 1, and a trigger in crossing n refers to crossing n − L.

Configuration
~~~~~~~~~~~~~

Latency, window, threshold, quotas and scrub interval are written to shadow
registers, which read back the value last written. The shadow values are copied
into the active configuration on the edge that starts phase 0. A write that
completes in phases 0 to 6 of crossing n is in force from crossing n+1, and one
that completes in phase 7 is in force from crossing n+2.

An APB transfer completes in the cycle in which ``psel``, ``penable`` and
``pready`` are high. A write completes in the first cycle of its access phase,
unless it is a READBACK write that waits for room in the reply queue. A read
has one wait cycle, which is the first cycle of its access phase. In that
cycle ``pready`` is low, and the register value and the response of the read
are registered. In the next cycle ``pready`` is high and the read completes
with that value on ``prdata`` and that response on ``pslverr``. A counter
therefore reads as its value in the first access cycle, before any count of
that cycle.

Ready and credit start
----------------------

``ready`` is low during reset and stays low while the banks run the relink
sweep that follows reset and the index clears its 512 slots, which takes at
least 1,024 cycles. While ``ready`` is low no record is taken, no credit is
given, no trigger is accepted and nothing is sent. Once risen, ``ready`` falls
only in reset. The relink sweep of a bank rebuilt by the scrubber leaves it
high, and the other banks keep working during it.

When ``ready`` rises, every column receives four credits, one on each of the
four cycles that follow the first cycle with ``ready`` high. With ``ready``
first high in cycle r, ``column_credit`` is all ones in cycles r+1 to r+4, and
admission takes no record before cycle r+4, so a credit for a taken record is
never due in a grant cycle. Column senders must set their credit count to zero
while ``ready`` is low.

The receiver of the output link returns one credit per free word of each of
its two buffers (eight each when empty) after ``ready`` rises. The block's own
output credit counters are zero after reset.

Ports
-----

================== ===== ======= ===========================================================
port               dir   width   function and timing
================== ===== ======= ===========================================================
clk                in    1       clock, 320 MHz
rst_n              in    1       synchronous reset, active low
ready              out   1       block ready, registered
crossing           out   9       write pointer, changes in the phase-0 cycle
column_valid       in    16      one record offered on column c in this cycle
column_record      in    16 x 40 record of column c (``record_t``), valid with ``column_valid[c]``
column_credit      out   16      one credit returned to column c in this cycle
trigger_valid      in    1       one trigger in this cycle, never back-pressured
trigger_tag        in    8       tag of the trigger, valid with ``trigger_valid``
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
prdata             out   32      APB read data, registered, valid when a read completes
pready             out   1       APB ready, low in the first access cycle of a read, for a READBACK request that waits and in reset
pslverr            out   1       APB error, valid when the transfer completes, registered for a read
================== ===== ======= ===========================================================

Column ports
------------

Each column port has its own 4-entry FIFO and a sender that holds up to four
credits. A record may be sent (``column_valid[c]`` high for one cycle with
``column_record[c]``) only when the sender holds a credit, and sending it uses
the credit. A credit seen in a cycle can be used from the next cycle. A record
sent without a credit, and any record sent after reset while ``ready`` is still
low, is dropped, counted once in PROTOCOL_ERRORS and sets STATUS bit 1. A record
sent while ``rst_n`` is low is dropped and not counted. All 16 columns can
break the protocol in the same cycle and each of their records is counted, so
PROTOCOL_ERRORS stays exact until it saturates. While ``ready`` is low the
column FIFOs are empty.

Admission takes at most one record per cycle, from the column FIFOs in round
robin, and only in the admission phases 7, 0, 1, 2, 3 and 4. A phase 2 in which
the crossing reader asks for the slot of a crossing two or more crossings behind
the trigger pointer is a catch-up cycle of the reader instead (see Run cap and
slot deadline), and it is not an admission phase. A record is therefore never
taken in phases 5 and 6 or in a catch-up cycle, and at most six records are
taken per crossing. ``column_credit[c]`` is high exactly one cycle after
admission takes a record of column c, whatever admission decides, so a refusal
never stalls a column. Records of one column are taken in the order they were
sent, and admission decides records in the order it takes them. Every decision
includes the effect of all records taken before it. A record for an open
crossing can wait at the head of admission for a free entry of a bank, as
described under Free entries, and the other columns wait behind it.

Record format
~~~~~~~~~~~~~

The record (``record_t``) is 40 bits wide. The stamp is the crossing in which
the hits were seen, as read from the ``crossing`` output.

======== ======= =====================================
bits     field   contents
======== ======= =====================================
39:29    region  region address
28:25    hit_map hit map
24:21    tot[3]  ToT value 3
20:17    tot[2]  ToT value 2
16:13    tot[1]  ToT value 1
12:9     tot[0]  ToT value 0
8:0      stamp   crossing stamp
======== ======= =====================================

Admission
~~~~~~~~~

A record is checked against the pointers of the cycle in which it is taken. A
record whose stamp is not an open crossing is late. A late record is counted in
LATE[c], sets no drop bit and is never delivered.

A record of column c for an open crossing is admitted when all of the following
hold. Otherwise it is refused, counted in REFUSED[c], and bit c of the
crossing's drop mask is set.

#. The crossing holds fewer than 63 records of column c.
#. usage(c) < QUOTA[c].
#. usage(c) < 64 (the reserve), or the shared count is trusted, shared < pool
   capacity and the threshold test passes.
#. The record reserved an entry when it was taken (see Free entries), and the
   bank of that entry is still in service in the cycle of the decision.

usage(c) is the number of entries that column c holds in crossings not yet
released or held (see Usage return), so a held crossing keeps its entries in
usage and in the shared count until its return. The other terms are these:

=================== ================================================================
term                value
=================== ================================================================
held(c)             usage(c) − 64
shared              sum over the columns of max(0, usage − 64)
pool capacity       max(0, 3,072 − 1,024 × (banks out of service))
free                pool capacity − shared
threshold test, k≥4 held(c) < free × 2^(k−4)
threshold test, k<4 held(c) × 2^(4−k) < free
=================== ================================================================

k is the THRESHOLD register (reset 4, a factor of one). A quota of zero turns
the column off. A quota below 64 limits the column to its quota. Because the 16
reserves and the pool add up to the 4,096 entries, a column below its reserve
and its quota is never refused for lack of space while every bank is in
service. This includes a record decided after a usage return whose lists have
not been spliced yet, because those lists count as free entries (see Free
entries). The shared count is trusted except while it is recounted after an
upset, as described under Counter upsets.

An admitted record is placed at the head of its crossing's list in one of the
banks. Records of one crossing spread over the banks in round robin.

The decision uses QUOTA and THRESHOLD as they are in force in the cycle two
after the take, so a take in phase 7 is decided with the configuration of the
next crossing and a take in phases 0 to 4 with that of its own crossing. The
pool capacity counts the banks in service in the cycle after the take, and a
record whose chosen bank leaves service before the decision is refused.

The index write, the bank append and the refused or late count of a record are
issued exactly three cycles after its take, and the counter register counts at
the edge after that. REFUSED[c] and LATE[c] therefore include a record in a read
that completes four or more cycles after its take.

Free entries
^^^^^^^^^^^^

Every bank in service keeps up to two entries of its free list prefetched.
A free entry of a bank is one in its free list or its prefetch, reserved or
not. A bank also counts as having a free entry while a release holds a list
of that bank that is not yet spliced. This holds from cycle g+2 of a release
that starts in cycle g (see Usage return, which also places a held return), the first take cycle whose
decision can see the usage that the release returns, up to the splice, after
which the entries are in the free list. A list whose codeword was
uncorrectable is never spliced and does not count.
In every admission phase the ingress offers the head record of the first
non-empty column after the column taken last, in round-robin order, and it
chooses again in every cycle, so a waiting record can be passed by a column
that became non-empty in between. A record sent in cycle t can be offered from
cycle t+1. Admission takes the offered record when one of these holds:

#. The record is late.
#. Its decision will refuse it whatever its entry, judged from the counts of
   the cycle before the take as listed below.
#. A bank in service has an unreserved prefetched entry.
#. No bank in service has a free entry.

Otherwise the record waits. For a take in cycle t of a record of column c for
crossing s, the second condition holds in each of the following cases, with
usage, the shared count, QUOTA, THRESHOLD and the pool capacity (from the banks
in service) as they are in cycle t−1:

* usage(c) ≥ QUOTA[c], with no usage return to column c in cycles t−1 to t+1,
* usage(c) ≥ 64 and a pool capacity of zero, with no usage return to column c
  in cycles t−1 to t+1,
* usage(c) ≥ 64 and a shared count that is not trusted and stays untrusted up
  to cycle t+2, with no usage return to column c in cycles t−1 to t+1,
* usage(c) ≥ 64, a trusted shared count, and shared ≥ pool capacity or a
  failed threshold test, with no usage return to any column in cycles t−1 to
  t+1,
* 63 records of column c in crossing s, when the last decision of column c
  that found its crossing at 63 records of column c, or brought it to 63, was
  of a record for crossing s taken in cycle t−3 or earlier, and the write
  pointer has not moved to s since.

The first four cases also require that no audit reload is issued in cycles
t−2 to t (see Usage reload). A usage return counts here when it returns at
least one record to a column. The shared count stays untrusted up to cycle
t+2 when t−1 lies in cycles e to e+13 of the recount that started last, in
cycle e (see Counter upsets). A decision that reads the column-count codeword
uncorrectable finds no count.

Admissions between cycle t−1 and the decision only raise usage and the shared
count, and the excluded returns and reloads are the only other changes of the
counts, so each case still holds at the decision, with two exceptions. A QUOTA
or THRESHOLD change that takes effect at a boundary applies to the decisions
of takes in the phase 7 before it and the phase 0 after it, and a bank can
return to service in cycle t or t+1.

A record for an open crossing that is taken while a bank in service has an
unreserved prefetched entry reserves one of them, in the bank that comes next
in round robin among those banks. This holds for a record taken by the second
condition as well, which is then decided like any other. One round-robin
pointer serves every crossing. It starts at bank 0 after reset, moves past
the chosen bank at every reservation whatever the decision, and a bank that
returns to service joins it in place. A reservation ends with the record's
append or refusal three cycles after the take, and the entry can be reserved
again from the next cycle. Only a record that reserved an entry can be
admitted (condition 4 of the decision). A record taken by the fourth
condition is therefore refused unless it is late, and so is a record taken by
the second condition with no unreserved entry. In the two exceptions above,
such a record is refused although its decision would have admitted it. A
record whose bank leaves service before its decision is refused, and only a
record decided while its bank was in service is appended to a bank that is
quarantined afterwards.

A record that its decision refuses for a reason other than its entry, but
that none of the cases above covers, waits like an admissible one. This
happens when the refusing count is reached by one of the records taken in
cycles t−3 to t−1, inside the window of a usage return or an audit reload,
when the shared count is not trusted at the decision but the recount that
runs in cycle t−1 is past cycle e+13 or has not started, when a later
decision of column c found another crossing at 63 records, and when the
record is refused for an uncorrectable slot codeword or because its bank
leaves service.

A bank refills its prefetch when its link port is free of appends, splices and
the crossing reader's reads, which come at most once in two cycles on one
bank, so admission never lets more than 16 consecutive admission-phase cycles
pass without a take while a record is offered. The bound holds for admission
as a whole. A column whose record is passed by other columns can wait longer.
The cycles in which a waiting record is taken depend on this port traffic and
are not specified further, and neither is the bank of a record whenever a
bank in service has no unreserved prefetched entry at the take.
``column_credit`` shows every take. A bank takes about two
appends per crossing when it is the only bank with a prefetched entry, because
it refills its prefetch only after the appends that emptied it. With every
column backlogged, admission takes about two records per crossing for every
bank in service, up to six. These rates were measured by ``make test``
(``dv/unit/admission``, case ``banks_out_full_rate``), with 5.97, 4.00 and
2.02 records per crossing for one, two and three banks out.

When more records arrive in one crossing than the banks in service can take,
the rest wait in the column FIFOs and are taken in later crossings, where they
are decided by the same rule. Six records below their reserves that arrive in
one crossing with one bank in service are therefore all admitted, over about
three crossings, unless their crossing closes first and they are late.

Banks out of service
^^^^^^^^^^^^^^^^^^^^

A quarantined or sweeping bank is out of service. Admission places no record
in it, and the pool capacity shrinks by 1,024 for each bank out. The decision
rule above gives the following outcome for a record of an open crossing that
is within its quota and the crossing's count of 63.

========== ============== ====================================== ======================================
banks out  pool capacity  column below its reserve               column at or above its reserve
========== ============== ====================================== ======================================
0          3,072          admitted                               pool and threshold test
1          2,048          admitted if the banks in service       pool and threshold test
                          have a free entry
2          1,024          as with one bank out                   pool and threshold test
3          0              as with one bank out                   refused
4          0              refused                                refused
========== ============== ====================================== ======================================

Every such refusal is counted in REFUSED[c] and sets bit c of the crossing's
drop mask, so truncation bit c is set in every event whose window covers the
crossing. Late records are late whatever the banks.

The reserves are guaranteed only while every bank is in service. With banks
out, the banks in service can be full of records that were placed before the
quarantine, and then a record below its reserve is refused. This needs every
entry of the banks in service to be in a list of the index, so it cannot
happen while the usage summed over all columns, plus the records of the
crossing released last, is below 1,024 times the number of banks in service.
With three banks out the pool capacity is zero, so only columns below their
reserves are admitted, and the 16 reserves fit exactly in the last bank.

Nothing waits for a bank that cannot supply an entry. With four banks out, or
with no free entry left in the banks in service, every record is taken in the
next admission phase and refused, so admission runs at six records per
crossing and returns every credit. Records that their decision will refuse
for their column's counts, such as those of a column at or above its reserve
with three banks out, are taken without waiting as described under Free
entries. A bank that returns to service after its
rebuild is chosen again from the cycle after it is in service. The pool
capacity of a decision counts the banks in service in the cycle after the
take.

Counter upsets
^^^^^^^^^^^^^^

Each of the 16 usage counters and the shared count is held in two
SECDED codewords with the same value (upset source 11), in both builds, and
all 34 codewords are decoded in every cycle. A single error is corrected in
the cycle it appears, written back corrected at the end of that cycle and
counted once in CORRECTED[11]. An uncorrectable codeword is counted once in
UNCORRECTABLE[11], in the cycle in which it first reads uncorrectable, which is
the cycle in which the upset lands. In that cycle the counter takes the value
of its other codeword, and the uncorrectable codeword is rewritten from the
other at the end of the cycle. When both codewords of one counter are
uncorrectable at once, the data bits of the first are used as they are stored
until the counter is next written.

The head, tail and free count of each bank are coded registers of the same
source. Every state codeword is counted on its own, so codewords found in the
same cycle add their number to the counter. For example, double errors found in
the free-list registers of three banks in one cycle add three to
UNCORRECTABLE[11]. An uncorrectable free-list register is also counted only in
the cycle in which it first reads uncorrectable. This matters during the relink
sweep after reset, which leaves the stored bits as they are until its last
write. While a bank is quarantined, which includes its rebuild sweep, its three
free-list registers are rewritten as zero in every cycle. A double error in one
of them is then not counted in UNCORRECTABLE[11], and a single error is still
counted in CORRECTED[11].

When any of the 34 codewords is first read uncorrectable in cycle e, admission
recounts the shared count from the usage counters. It reads one usage counter
per cycle, column 0 in cycle e+1 to column 15 in cycle e+16, merges every
admission, usage return and audit reload of those cycles exactly (a change to
a column that has already been read moves the sum by its change of
max(0, usage − 64)), and writes the sum over
the columns of max(0, usage − 64) into the shared count at the end of cycle
e+16. A codeword first read uncorrectable during a recount starts it again
from column 0. From the end of a recount until a codeword is next read
uncorrectable, the shared count equals that sum in every cycle.

The shared count is not trusted from the cycle in which any of the 34
codewords is first read uncorrectable up to the last cycle of the recount that
follows, which is 17 cycles when no other upset meets it. A record decided in
one of these cycles (a take in cycle t is decided in cycle t+2) is refused
when usage(c) ≥ 64, counted in REFUSED[c] and sets its drop bit. Records below
the reserve are decided as usual. Admission does not wait for the recount, places no record
because of it, and is otherwise unchanged, so an upset of the shared count
itself can only refuse records above the reserve for the length of the
recount.

A double error in one codeword of a usage counter therefore leaves the usage
of its column unchanged, and the recount that follows finds the same shared
count. A usage counter is not recounted. Only a double error in both
codewords of one counter at once loses its value. The column is then decided
with the stored data bits, the recount makes the shared count agree with them,
and the accounting audit reloads the column at the end of its next trusted
pass (see Usage reload). In the lite build the column and the shared count
then keep the error until reset. A usage return larger than the stored usage
leaves it at zero.

Usage return
~~~~~~~~~~~~

Crossings are released in crossing order. While ``ready`` is low no crossing
holds records, and the expiry pointer follows the trigger pointer by one
crossing per cycle without reading the index, from the settle phase of the
crossing in which the trigger pointer passed it. Once ``ready`` is high, the
release of a crossing is due when all of the following hold:

* the settle phase (phase 5) of the crossing in which the trigger pointer
  passed it has been reached,
* four cycles have passed since the previous release started, and every
  splice of the previous release has been accepted by its bank,
* any copy of the crossing for an event is complete, or the write pointer has
  reached the crossing's slot deadline (write − crossing ≥ 508) and the
  reader's read of its slot has been granted.

The cycle in which a copy completes is not specified, but it is before the
summary of the event that covers the crossing is on ``out_data``. A release
that is due only by the second half of the last condition is a hold. It runs
like any release, with the same index cycles, slot read, clear and move of the
expiry pointer, but it splices no list, returns no usage and does not count as
a list waiting for its splice under Free entries.

A crossing counts as held from the start cycle of its hold to the start cycle
of its return. Held crossings are returned one at a time, in the order in which
they were held, once their copies are complete. A return needs no index cycle
and starts in phase 3 (cycle h) of the first crossing in which the copy is
complete and no release started in the phases 6 to 2 before it, whose usage
groups would meet those of the return. Release starts no release in phases 3
and 4 of a crossing in which a return starts, and a release that is due is
never held back otherwise, so a settle-phase release and a return fit in every
crossing. The return does not give way to a release that is due in its phase 3,
because a take in that cycle already counts the lists of the return as free
entries and so decides whether release gets the index.
The return splices the lists of the crossing from the slot word that the reader
keeps, with its splice requests in cycle h+1, and returns columns 4k to 4k+3 in
cycle h+1+k, so a take in cycle t sees group k exactly when t+2 ≥ h+2+k. Under
Free entries a held return counts as a release that starts in cycle h−2. The
crossing in which a copy completes is not specified, so neither is h, beyond
coming after the hold.

Release owns the index in the settle phase and is served first in every cycle
that its owner leaves unused. A due release therefore starts in the first cycle
that is a settle phase, an admission phase in which no record for an open
crossing is taken (a late record does not read the index), or a phase 6 that the
crossing reader leaves unused. A catch-up cycle goes to the reader. A crossing
that no trigger covers is released in the settle-phase cycle of the crossing in
which the trigger pointer passed it, unless earlier releases are still pending.

A release that starts in cycle g reads the slot and moves the expiry pointer
on at the end of cycle a = g+3. It returns the records of the crossing to the
usage of their columns in four groups, columns 4k to 4k+3 in cycle a+k.

A take in cycle t is decided in cycle t+2, with the usage and shared counts of
that cycle. They include every return issued up to cycle t+1 and every earlier
take, so the take sees the return of group k exactly when t+2 ≥ a+1+k. The
expiry pointer and the number of held crossings can be observed through the
test access paths. The number rises by one at the end of the start cycle of a
hold and falls by one at the end of the start cycle h of a return.

Trigger protocol
----------------

A trigger is one cycle with ``trigger_valid`` high and its tag on
``trigger_tag``. It is accepted when all of the following hold:

* ``ready`` is high,
* the trigger queue holds fewer than 32 triggers,
* no trigger has been accepted yet for the crossing at the trigger pointer.

Otherwise it is lost and counted in TRIGGERS_LOST. A trigger lost in cycle n
sets the lost-trigger flag of the first summary formed in cycle n or later. A
summary is formed when it enters the 4-word queue ahead of the output, at
least two cycles before it is on ``out_data``. An accepted trigger is counted
in TRIGGERS_ACCEPTED.

The trigger refers to the crossing T at the trigger pointer in the cycle in
which ``trigger_valid`` is high, and its window covers the crossings T to
T+W−1, with W the window in force in that cycle. The later crossings of a window
are still open when the trigger arrives and close as the trigger pointer
reaches them. A trigger keeps its queue entry until the last word of its event
has been handed to the output, one cycle before it is on ``out_data``, and the
entry is free again at most four cycles after that word is on ``out_data``. A
trigger that meets the freeing of the 32nd entry within that interval may be
accepted or lost.

Output link
-----------

The output link carries two virtual channels, event data (``out_channel`` 0)
and service (``out_channel`` 1), each with its own credit counter for the
receiver's 8-word buffer.

* Each counter runs from 0 to 8 and is zero after reset.
* Each cycle with ``out_credit_event`` or ``out_credit_service`` high adds one
  credit to that channel. A credit returned while ``ready`` is low is ignored
  and counts no error.
* A credit returned while the counter holds 8 is dropped, counted in
  CREDIT_ERRORS, and STATUS bit 2 is set, unless a word of that channel is
  chosen in the same cycle, with the word on ``out_data`` in the next cycle.
  Then the return is kept.
* A word uses one credit. No word is sent on a channel whose counter is zero.
  The words seen on a channel up to any cycle never outnumber the credits
  returned for it before that cycle.
* A channel is eligible in a cycle when ``ready`` is high and the channel has
  a word and a credit. The choice is made in the cycle before the word is on
  ``out_data``, with the eligibility of that cycle, and a credit returned in
  cycle n counts from cycle n+1. When both are eligible the event channel goes
  first, except that the service word is sent when both channels were eligible
  in each of the previous seven cycles and the event channel won all of them.
  The service channel therefore gets at least one word in every eight.

At most one word is sent per cycle. Words of one channel are never reordered,
and a channel without credit never blocks the other.

Event words
~~~~~~~~~~~

Events are sent on the event channel in trigger order, and the words of two
events never interleave. An event consists of a header, a summary and then its
record words.

* The header is sent as soon as the event is the oldest unsent event and the
  trigger pointer has reached the last crossing of its window, that is when
  trigger − T ≥ W − 1 (mod 512) or the copy of that crossing is complete.
* The summary is sent once every crossing of the window has been copied
  completely.
* The record words follow in crossing order. Within one crossing the order is
  free (it follows the reader's walk over the four banks).
* A record is read from the event buffer at most four record words before it
  is on ``out_data``. The uncorrectable flag of a record word is that of the
  event buffer word as it was read.

The two high bits of every word give its type.

========== ===== ====================================
type       value word
========== ===== ====================================
RECORD     0     record word
HEADER     1     event header
SUMMARY    2     event summary
SERVICE    3     service word
========== ===== ====================================

Header word (``header_word_t``):

======== ================ ============================================
bits     field            contents
======== ================ ============================================
63:62    word_type        1
61:54    tag              trigger tag
53:45    crossing         trigger crossing T
44:43    window_less_one  W − 1
42:0     reserved         zero
======== ================ ============================================

Summary word (``summary_word_t``):

======== ================ ============================================
bits     field            contents
======== ================ ============================================
63:62    word_type        2
61:54    tag              trigger tag
53       uncorrectable    an index or link word read for the event, the data word of a record copied for it, a run descriptor or its trigger queue entry was uncorrectable
52       trigger_lost     a trigger was lost since the previous summary was formed
51       crossing_lost    zero, because no crossing is lost (see Run cap and slot deadline)
50:25    reserved         zero
24:16    record_count     number of record words that follow (0 to 256)
15:0     truncated        one bit per column
======== ================ ============================================

Record word (``record_word_t``):

======== ================ ============================================
bits     field            contents
======== ================ ============================================
63:62    word_type        0
61       uncorrectable    the record was read uncorrectable from the bank or event buffer
60:57    column           column of the record
56:40    reserved         zero
39:0     record           the record as it was sent
======== ================ ============================================

The records of an event are all records admitted for the crossings T to
T+W−1 of its trigger, each once per event. A record admitted for a crossing
512 crossings later, with the same stamp, belongs to that later crossing only. A record of a crossing covered by two triggers is
sent in both events.

Truncation bit c of the summary is set when column c had a record refused for
a crossing of the window (drop mask), or when a record of column c for a
crossing of the window was not copied, because of the run cap or a walk
stopped by an uncorrectable link word. The reader finds uncopied records by
comparing the copied records of each column with the slot's column count. Late
records set no bit.

When a slot word of a crossing is read uncorrectable for the event, the
summary uncorrectable flag is set and the truncation bits of that crossing are
these:

======================= ===================================================
uncorrectable word      truncation bits of the crossing
======================= ===================================================
drop mask               all 16
column counts           drop mask and columns dropped by the run cap, or all 16 when a walk stopped or a list word was uncorrectable
list of one bank        drop mask and the columns of the records not copied from that bank
run descriptor          all 16, and the crossing carries no records
======================= ===================================================

Run cap and slot deadline
~~~~~~~~~~~~~~~~~~~~~~~~~

The reader copies every covered crossing once into the event buffer, as a run,
starting at the settle phase after the crossing closes. A run holds at most
256 records for W = 1, 128 for W = 2 and 64 for W = 3 or 4. Records past
the cap are dropped, counted in RUN_CAP_DROPS and flag their column. Which
records of the crossing are dropped is free. A run shared by triggers of
different windows keeps the cap that the first trigger that covers its crossing
gave it. All runs of one event must fit in the event buffer together, because a
walk waits while the buffer is full and only the oldest event can free it. The
new runs of a trigger therefore take the largest cap among 256, 128, 64, 32, 16
and 8 that is at most 256/W and at which the caps of the shared runs and of the
new runs add up to at most 256. Only a window change makes this smaller than
256/W. For example, a trigger with W = 4 whose crossing is the last one of a
window of 2 (cap 128) gives its three new runs a cap of 32.

The reader reads the slot of every covered crossing from the settle phase after
the crossing closes, whether or not the event buffer has room, and keeps the
slot word of every run that it has not finished copying, up to the 128 runs of
the event buffer. It asks for a slot whenever a run is known and its crossing
has closed. It has one slot read in flight, and a read granted in cycle g can
be followed by a request in cycle g+3. The reader is served in phase 6, in
every catch-up cycle, and in any cycle that release and admission leave unused,
after release and ahead of the scrubber. A catch-up cycle is a phase 2 in which
the reader asks for the slot of a crossing c with trigger − c ≥ 2 (mod 512), so
the crossing at the trigger pointer and the one before it wait for phase 6. A
reader that has fallen two crossings behind the trigger pointer therefore gets
two slot reads per crossing, in phases 2 and 6, while admission takes at most
five records in that crossing. Because the trigger pointer moves by at most two
crossings per crossing, every slot read is granted within three crossings of
the settle phase after its crossing closed, well before the slot deadline.

A bank read of the walk is answered two cycles after it is issued, and the next
read of that bank can be issued in the cycle in which the answer arrives, with
the corrected link of that answer, so a walk issues at most one read every two
cycles on one bank. No read follows an uncorrectable link word or the last entry
that the list's count allows. A walk writes at most one record per cycle into
the event buffer, and it waits while the event buffer is full.

A slot must be free again before the write pointer returns to it, so a crossing
whose copy is not complete when write − crossing ≥ 508 (mod 512), its slot
deadline, is held. Release clears its slot and moves the expiry pointer on as
for any release, but it splices none of its lists and returns none of its usage
(see Usage return). The reader goes on copying it from the slot word that it
keeps, so the lists, which no splice has touched, are read as they were. Once
the copy is complete, release returns the held crossing: it splices its lists
and returns its usage as a release does. A copy is therefore never cut at the
deadline, whatever the latency, the banks that hold the records or the state of
the output. No crossing is lost, so the crossing_lost flag of the summary is
always zero and CROSSINGS_LOST stays zero. Every accepted trigger produces one
event with all records of its window up to the run caps.

While the output stalls the
event buffer, held crossings keep their entries, so admission refuses records
once the banks are full (counted in REFUSED and flagged in the drop masks), and
the trigger queue counts triggers as lost once it is full. Nothing is lost from
an event that has been accepted.

The reader keeps each slot word as six SECDED codewords, one for the list of
each bank, one for the column counts and one for the drop mask. Each carries
its field and a flag that the index codeword was read uncorrectable. A store
codeword read uncorrectable is treated as the index codeword it holds would be,
as listed under Errors, so a list codeword of bank b stops the copy of bank b,
quarantines bank b and is not spliced at the return, a column-count codeword
returns no usage, and a drop-mask codeword sets all 16 truncation bits.

Service words
~~~~~~~~~~~~~

Service words (``service_word_t``) carry register readback replies and counter
reports.

======== ================ ============================================
bits     field            contents
======== ================ ============================================
63:62    word_type        3
61:60    kind             1 READBACK, 2 REPORT
59:48    address          register address
47:32    reserved         zero
31:0     data             register or counter value
======== ================ ============================================

A write to READBACK with a register address queues one READBACK word carrying
that address and the register value in the cycle the write completed (for a
counter, the value before any count of that cycle). The replies wait in a
4-entry queue that is served ahead of reports. A READBACK write that finds the
queue full holds ``pready`` low until there is room. A READBACK write whose
data has any of bits 31:12 set, or names an unmapped address, completes with
PSLVERR and queues nothing.

A write to REPORT starts a report pass of one REPORT word for every upset
counter, in the order POINTER_DISAGREEMENTS, CORRECTED[0..11],
UNCORRECTABLE[0..11] (25 words). Each word carries the counter's address and
its value at the time the word is formed, and the first word can be offered
two cycles after the write completes. A REPORT write while a pass is being sent
queues one more pass. Further REPORT writes while that pass waits are merged
into it, because its words read the counters when they are formed anyway.

Registers
---------

The registers are 32 bits wide at 12-bit byte addresses. Counters are 16 bits,
saturate at 65,535, read as zero-extended 32-bit values and are cleared by any
write. A read of an unmapped address, a write to a read-only register and a
write of an out-of-range value complete with PSLVERR and change nothing. A
range applies to the whole 32-bit word, so a write to a register with a range
is out of range when it sets a bit outside the register's field. An address
whose bits 1:0 are not zero is unmapped.

========= ====================== ====== =========== ==========================================
address   name                   access reset       contents
========= ====================== ====== =========== ==========================================
0x000     ID                     RO     0x4B484201  block identifier
0x004     STATUS                 RO/W1C 0           bit 0 ready (RO), bit 1 protocol error seen (W1C), bit 2 credit error seen (W1C), bits 7:4 bank quarantined (RO)
0x010     LATENCY                RW     100         trigger latency in crossings, 4 to 500
0x014     WINDOW                 RW     1           window in crossings, 1 to 4
0x018     THRESHOLD              RW     4           k = 0 to 7, pool factor 2^(k−4)
0x01C     SCRUB_INTERVAL         RW     0           0 to 255, 0 is the fastest rate
0x020     READBACK               WO     reads 0     write a register address to queue its value
0x024     REPORT                 WO     reads 0     any write queues the upset-counter report
0x040+4c  QUOTA[c]               RW     4096        entries column c may hold, 0 to 4096
0x080+4c  REFUSED[c]             count  0           records of column c refused
0x0C0+4c  LATE[c]                count  0           late records of column c
0x100     PROTOCOL_ERRORS        count  0           records sent without a credit
0x104     TRIGGERS_ACCEPTED      count  0           triggers accepted
0x108     TRIGGERS_LOST          count  0           triggers lost
0x10C     EVENTS_SENT            count  0           summary words sent
0x110     RUN_CAP_DROPS          count  0           records dropped past a run cap
0x114     CROSSINGS_LOST         count  0           lost crossings, stays zero because none is lost
0x118     CREDIT_ERRORS          count  0           output credits returned beyond 8
0x11C     POINTER_DISAGREEMENTS  count  0           cycles in which the pointer copies disagreed
0x140+4i  CORRECTED[i]           count  0           single errors corrected, upset source i
0x180+4i  UNCORRECTABLE[i]       count  0           uncorrectable words found, upset source i
========= ====================== ====== =========== ==========================================

The upset sources i are numbered as in ``upset_source_e``.

===== ======================================
i     source
===== ======================================
0..3  data RAM of bank 0 to 3
4..7  link RAM of bank 0 to 3
8     crossing index
9     event buffer, run descriptors and slot words kept by the reader
10    trigger queue
11    coded state registers (free lists, admission counters)
===== ======================================

A write to STATUS never gives PSLVERR. Only bits 1 and 2 of the written data
act, and each clears its bit when set.

Writes to QUOTA, LATENCY, WINDOW, THRESHOLD and SCRUB_INTERVAL go to the shadow
registers and are in force from a later boundary as described under
Configuration. A W1C bit that is written in the same cycle as a new error of its
kind stays set. A counter that is written in the same cycle as it counts holds
zero or the amount counted in that cycle afterwards, and the order is free.

Limits
------

================================== ==========================================
quantity                           value
================================== ==========================================
columns                            16
column credits                     4 per column
bank entries                       4 × 1,024
reserve                            64 entries per column
shared pool                        3,072 entries
threshold factors                  1/16, 1/8, 1/4, 1/2, 1, 2, 4, 8
records per column and crossing    63
records taken per crossing         6 (phases 7, 0, 1, 2, 3, 4)
catch-up phase of the reader       2
latency                            4 to 500 crossings
window                             1 to 4 crossings
trigger queue                      32 triggers
triggers accepted per crossing     1
event buffer                       256 records
run descriptors                    128
run cap                            256, 128, 64 and 64 records for W = 1 to 4
slot deadline                      write − crossing ≥ 508
slot words kept by the reader       128, one per run
settle phase                       5
output credits                     8 per channel
service share                      at least 1 word in 8
readback queue                     4 replies
first event word                   within 48 cycles after the trigger pointer reaches the window's last crossing, or after the previous event's last word is on ``out_data`` if that is later
readback reply                     within 64 cycles with the event channel saturated
================================== ==========================================

Errors
------

=============================================== =========================================================
condition                                       outcome
=============================================== =========================================================
record for a crossing that is not open          not stored, LATE[c]
quota, pool, threshold or count cap             not stored, REFUSED[c], drop bit of the crossing
list word of the record's bank or column counts not stored, REFUSED[c], drop bit, bank quarantined for a list word
record sent without a credit                    dropped, PROTOCOL_ERRORS, STATUS bit 1
trigger not ready, queue full or second         TRIGGERS_LOST, trigger_lost flag in the next summary
single-bit error in any protected word          corrected in the output, CORRECTED[i] once for every read of the word, scrub reads included. A walker has the word rewritten.
uncorrectable data word                         record sent with its flag, summary flag, UNCORRECTABLE[b], no quarantine. A scrub read counts it and keeps the stored bits.
uncorrectable link word (any read or pop)       record not sent, walk of that bank stops, truncation bits for the records not copied, summary flag, bank quarantined, UNCORRECTABLE[4+b]
uncorrectable link word found by a scrub read   bank quarantined unless the entry is prefetched, UNCORRECTABLE[4+b], stored bits kept
scrubbed slot codeword uncorrectable, in use    not rewritten, UNCORRECTABLE[8], bank b quarantined for a list codeword of bank b
scrubbed slot codeword uncorrectable, unused    all six codewords rewritten as zero, UNCORRECTABLE[8], no quarantine
uncorrectable drop mask of a slot               refusals set no drop bit, summary flag
uncorrectable free-list register                bank quarantined, UNCORRECTABLE[11] unless the bank is already quarantined
uncorrectable shared count word                 value taken from the other word, records at or above the reserve refused until the recount ends 16 cycles later, UNCORRECTABLE[11]
uncorrectable usage counter word                value taken from the other word, records at or above the reserve refused until the recount ends, UNCORRECTABLE[11]
both words of one usage counter uncorrectable   column decided with the stored value until the audit reloads it
no free entry in any bank in service            not stored, REFUSED[c], drop bit
quarantined bank in the default build           rebuilt once every crossing open at the quarantine is released
uncorrectable column counts at release          usage of that slot is not returned
uncorrectable event buffer word                 record word flag, UNCORRECTABLE[9]
uncorrectable run descriptor                    no records of that crossing, all truncation bits, summary flag, UNCORRECTABLE[9]
uncorrectable trigger queue entry               header and summary carry the raw tag and crossing, summary flag, UNCORRECTABLE[10]. Window, records, record count and truncation bits stay correct.
run past its cap                                records dropped, truncation bits, RUN_CAP_DROPS
copy not complete at the slot deadline          crossing held, slot cleared, lists and usage returned when the copy is complete
uncorrectable slot word kept by the reader      as the index codeword it holds, UNCORRECTABLE[9]
output credit beyond 8                          credit dropped, CREDIT_ERRORS, STATUS bit 2
unmapped address, RO write, value out of range  PSLVERR, no change
=============================================== =========================================================

Sources 0 to 8 find at most one word in a cycle. The data RAM and the link RAM
of a bank each have one read in a cycle, shared by their clients and their
walkers. The crossing index counts each codeword of a slot read on its own and
passes the counts on at one per cycle, so codewords found together reach
CORRECTED[8] or UNCORRECTABLE[8] over the following cycles. Its backlog holds
at most 15 counts of each kind, and counts beyond that are dropped, which only
several bad codewords read in consecutive cycles can cause. Sources 9, 10 and
11 add the number of words found in a cycle. The event builder can read a run
descriptor and an event buffer word in one cycle, and the reader a kept slot
word in the same cycle. A kept slot word counts as one word of source 9, in
CORRECTED[9] when any of its six codewords had a single error and none was
uncorrectable, and in UNCORRECTABLE[9] when any was uncorrectable. The trigger queue decodes
its 32 entries and compares the copies of its 32 bindings in every cycle, and
CORRECTED[10] adds the entries with a single error and the bindings whose
copies differ. An uncorrectable entry keeps its bits and is counted in
UNCORRECTABLE[10] once, in the cycle in which the header of its event is
formed, so a double error in an entry that holds no trigger is not counted and
is overwritten by the next trigger. The state registers are listed under
Counter upsets. Every source registers its count once ahead of the counter, so
a word found in cycle e is included in CORRECTED[i] or UNCORRECTABLE[i] from
cycle e+2.

Bank reads never write back, so a word with a single error is counted again on
every read until an append, a splice, the relink sweep or a scrub write-back
rewrites it. A free-list pop reads the link word of the free entry, so a double
error in a free entry also quarantines its bank. A quarantine takes effect in
the cycle after its cause. An append decided before that is still written.

Each bank pops up to two free entries ahead of its appends. These are its
prefetched entries. An append always takes the oldest prefetched entry,
whichever record reserved an entry of the bank, because a reservation counts
entries and names none. The relink sweep links all 1,024 entries into the
free list in address order with entry 0 at the head and leaves the prefetch
empty. The bank is in service from the cycle after its last sweep write,
cycle x. It pops entry 0 in cycle x and entry 1 in cycle x+2, each a cycle
later for every cycle in which a splice, an append or a read of the bank
takes the link port, so entry 0 can be reserved from cycle x+1 and entry 1
from cycle x+3. After reset both are prefetched before admission takes its
first record. The entries of a bank are therefore handed out in address order
until its first splice. An entry is
prefetched from the cycle after its pop is granted until the cycle in which
its append writes the link word. Nothing reads the link word of a prefetched
entry, because its next pointer has been taken by the pop and the append
rewrites the whole word. A link walker read that is granted while the entry
is prefetched and finds the word uncorrectable is therefore counted in
UNCORRECTABLE[4+b] and keeps the stored bits, but quarantines no bank. The
same double error in an entry on the free list or in a list of the index
quarantines the bank.

A read-modify-write of a protected word never re-encodes a word that decoded
as uncorrectable. The stored bits are kept and the error action of that word is
taken. A quarantined bank takes no new records. Its prefetched entries are
offered to no later record, take only the appends decided before the
quarantine and are dropped by the rebuild. Its lists are still read and
released but not returned to its free list. The pool capacity drops by 1,024 for every bank out of service.

Requests that meet
------------------

================================================= ================================================================
requests                                          outcome
================================================= ================================================================
two records for one crossing                      decided in take order, each seeing the other's count and usage. Their order in the event is free.
two records of different columns, one crossing    same, and their order in the event is free
record taken in phase 7 of the crossing           checked with the pointers of phase 7, so it is still open, and decided with the quota and threshold of the next crossing
trigger in phase 7 before a boundary              refers to the crossing at the trigger pointer in phase 7, and gets all of its records, because copy and release start at the settle phase
trigger on a crossing as it expires               the crossing is not released before the trigger pointer has passed it and the settle phase has come, so the trigger gets it
second trigger while the trigger pointer holds    lost, because the trigger pointer still names the same crossing
trigger while the queue frees an entry            accepted or lost, as given under Trigger protocol
admission and release of one column in one cycle  both take effect, and usage and shared never miss an update. A take in cycle t sees every return issued up to cycle t+1, as given under Usage return.
recount step and an update of the same column     both count, so the recount ends with the exact sum
last bank leaves service while a record waits     the record is taken in the next admission phase and refused
catch-up cycle and a waiting record               the record is not taken in the catch-up cycle. It can be taken from phase 3, and a take in phase 7 is decided with the configuration of the next crossing as usual.
catch-up cycle and a due release                  the reader is served. Release starts in a later cycle that it is given.
catch-up cycle and an index scrub                 the reader is served. The scrubber waits for a cycle that no other client uses.
hold and the end of the copy in one cycle         the hold goes ahead, and the crossing is returned as held in a later phase 3
held return and a release due in its phase 3      the return goes first, and the release starts in the settle phase or a later cycle that it is given
held return after a release in phases 6 to 2      the return waits for phase 3 of a later crossing, so that the usage groups never meet
held return and a quarantine of its bank          the list of that bank is not spliced, as for any release of a quarantined bank
splices of a held return and a release, one bank  both lists are spliced, the one waiting longer first
rebuild and a held list of the bank               the relink sweep waits until every crossing held when the noted crossing was released has started its return
splice, append and read on one bank               splice first, then append, read and prefetch pop, except that an append that has waited a cycle goes before the splice, so every append is written within two cycles of its issue
scrub write-back and append to one word           the write-back is dropped because the word was written after the scrub read, and the appended word stays
scrub write-back and splice onto the word         the write-back is dropped and the new link of the free-list tail stays
scrub write-back and relink sweep of the word     the write-back is dropped and the swept word stays
scrub correction and read of one word             both reads are decoded and counted, the read's output is corrected, and the write-back goes ahead
scrub correction and release of the word's list   the write-back goes ahead, because a splice moves the list onto the free list without changing its words
data and link scrub of one entry                  served in the same cycle when both ports are free, and each port applies the rules above to its own word
index write-back and another write of the slot    codewords written after the scrub read keep the newer value, and only the others are written back
index read of a slot written in the same cycle    the read returns the codewords being written and the others as stored. The RAM read of a codeword being written is skipped and the codeword is taken from the write.
read and write of one word of a 1R1W memory       never issued. The index skips the read as above. An event buffer word or run descriptor is read only after the write that fills it, and written again only after its run is freed.
scrub and any other request on one port           the other request is served and the scrub waits
second fault in a bank waiting for its rebuild    the bank is rebuilt once, after the crossing noted at the first fault is released
fault in a bank during its relink sweep           no effect, because the sweep rewrites every word
both channels want the link                       event first, service at least one word in eight
credit return and word on one channel             both counted, so a return at a count of 8 is kept when a word of that channel is chosen in the same cycle, the word on ``out_data`` in the next cycle
quota change while the pool is full               in force from the next boundary. Entries above a lowered quota are kept, and the column is refused until its usage falls below the quota. A raised quota still meets the pool and threshold test.
readback with the reply queue full                ``pready`` stays low until a reply leaves. The reply carries the register value of the cycle in which the write completes.
APB write in phase 7                              in force one crossing later than a write in phases 0 to 6
counter written while counting                    free, the counter holds zero or the amount of that cycle
W1C write and a new error in one cycle            the bit stays set
================================================= ================================================================

Scrubber
--------

The scrubber reads every word of the bank data RAMs, the bank link RAMs and
the crossing index in slots that their owners leave idle, and has every single
error it finds rewritten. It also returns a quarantined bank to service once no
list can refer to it. It is placed when SCRUBBER is 1.

Walkers
~~~~~~~

Nine walkers run independently. Each reads its memory in address order and
starts again at address 0 after the last one.

===================== ========== ================================================
walker                steps      one step
===================== ========== ================================================
data walker, bank b   1,024      data scrub of one entry on the data port of bank b
link walker, bank b   1,024      link scrub of one entry on the link port of bank b
index walker          512        read of one slot, all six codewords together
===================== ========== ================================================

A walker takes at most one step in any SCRUB_INTERVAL cycles of the active
configuration. The values 0 and 1 both allow a step in every cycle. The walkers
start when ``ready`` rises and start again at address 0 after every reset. The
index walker does not start a pass at slot 0 while the accounting audit holds
it back.

The data and link walkers of a bank each have their own scrub port on the
bank and never wait for each other. A bank accepts a data scrub in a cycle
that append, read, the relink sweep and a pending data write-back leave free
on the data port. It accepts a link scrub in a cycle that release, append,
read, free-list prefetch, the relink sweep and a pending link write-back leave
free on the link port. An idle bank therefore serves both walkers in the same
cycle. The index serves the scrubber only in a cycle that admission, release
and the crossing reader leave unused, as described under Usage return.

A pass of N steps ends within N × max(1, SCRUB_INTERVAL) cycles in which the
walker was not refused, with N from the table above. A cycle in which the walker
is due but not served, or held back at slot 0, does not count. On an idle bank
at interval 0 both walkers take a step in every cycle, so each of their passes
takes 1,024 cycles.

Write-back
~~~~~~~~~~

A scrub read is decoded like any other read of the word. A bank word with a
single error is written back corrected, through the port of the word, in the
first cycle that the port is free. The write-back is dropped when the word has
been written after the scrub read, by an append, a splice onto the free-list
tail or the relink sweep. The two ports of a bank follow this rule each on
their own, so a data and a link scrub of one entry can be in flight together.
On the bank interface (``khb_bank_if``), ``scrub_data_written`` is valid only
with ``scrub_data_done`` and is asserted exactly when the write-back of that
result was dropped for this reason, and ``scrub_link_written`` likewise with
``scrub_link_done``.

The index presents the slot two cycles after the grant, with every write up to
that cycle merged in. Exactly three cycles after the grant the scrubber writes
back the codewords that were presented as corrected and not uncorrectable,
with the data it was presented. A codeword written by another client after the
scrub read is never presented as corrected, so a newer write is never undone.

A slot that holds no crossing must contain zeros, because reset and every
release clear it. When the index walker is presented a slot s with
off(s) > off(write), taken with the pointers of the presentation cycle, the
scrubber writes all six codewords back as the all-zero codeword three cycles
after the grant, whatever they decoded to. No bank is quarantined for such a
slot, and the audit is handed it as zeros with no uncorrectable codeword. The
write cannot undo a newer one, even when the write pointer moves into the slot
after the grant. A record is taken only for an open crossing, so no client
writes the slot while it holds no crossing, and because the index serializes
read-modify-writes, a client granted after the scrub read is presented the
zeros. The only write that can land between the scrub read and the write-back
is the clear of the slot's own release, because the expiry pointer moves one
cycle after that clear, and the write-back repeats its zeros.

Otherwise a word that decoded as uncorrectable is never written back. Its
stored bits are kept, and its error action is taken as for any other read.

Every scrub read is counted like any other read. A single error found by a
walker adds one to CORRECTED[i], and an uncorrectable word one to
UNCORRECTABLE[i], for each scrub read of the word. A write-back is not counted.
An index scrub read counts each codeword of the slot on its own.

Quarantine and rebuild
~~~~~~~~~~~~~~~~~~~~~~

A bank is quarantined by any of these faults:

========================================= ==========================================
fault                                     found by
========================================= ==========================================
uncorrectable link word                   crossing reader, free-list pop, or link walker on an entry that is not prefetched
uncorrectable list codeword of the bank   admission, release, crossing reader, or index walker in a slot that holds a crossing
uncorrectable free-list register          the bank itself
free count that differs from the lists    accounting audit
========================================= ==========================================

An uncorrectable list codeword of bank b that the index walker is presented in
a slot that holds a crossing quarantines bank b two cycles after the
presentation.

In the first cycle in which the scrubber sees bank b quarantined, it notes the
write pointer w. Admission places no record in a quarantined bank, so every
entry of the bank belongs to a crossing up to w. The scrubber waits until w has
been released, which holds once off(w) > off(write), and until every crossing
that was held in the first cycle in which that holds has started its return
(see Usage return). A crossing held later has no list in the bank. It then starts
the relink sweep of the bank. The sweep writes every data and link word of the bank with a
valid codeword and links all 1,024 entries into its free list. It takes 1,024
cycles, plus one for every cycle in which an append or a read of the bank takes
its ports. When it ends the bank is in service with 1,024 free entries, its
STATUS bit clears and the pool capacity grows by 1,024 again.

A bank is therefore out of service for about L + 2 crossings and the sweep,
with L the latency in force, and longer while crossings are held. ``ready`` stays high during the sweep, and the
rest of the block keeps working.

Further faults in a bank that waits change nothing. The noted crossing stays
and the bank is rebuilt once. A fault during the sweep is ignored, because the
sweep rewrites every word, and a fault after the sweep starts a new quarantine.
Each bank is rebuilt on its own, and any number of banks can wait or sweep at
the same time.

A reset during a rebuild ends it. As after every reset, all banks run the
relink sweep, no bank is quarantined and the walkers start again at address 0
once ``ready`` rises.

Accounting audit
~~~~~~~~~~~~~~~~

While the index walker reads the 512 slots in order, the audit adds up what
the index says is held. For every column it sums the 16 column counts of the
slots, and for every bank it sums the count of that bank's list in each slot.
A released slot and a slot that was never used hold zeros. An admission or a
release of a slot that the walker has already read in the pass is added to or
taken from the sums in the cycle it is written, so at the end of the pass the
sums are what the usage counters and the banks must hold at that moment. An
event on a slot that the walker reads later is already in what it reads.

A pass starts when the walker reads slot 0 and the audit is idle. From then on
the walker does not start another pass until the audit has finished. The audit
checks the free counts four cycles after the walker is presented the last slot,
or in the first later cycle in which release does not clear a slot, and then
compares the 16 usage sums with the usage counters, one column per cycle. A
pass therefore adds about 21 cycles to the 512 walker steps.

Trusted pass
^^^^^^^^^^^^

The sums of a pass are used only when all of these hold:

* The slots came in the order 0 to 511, and no slot was read outside the pass.
* Every slot whose column-count codeword was uncorrectable when the walker read
  it was released later in the same pass, with the codeword still
  uncorrectable, and there were at most four such slots.
* No slot that the walker read with good column counts was released later in
  the pass with uncorrectable column counts.
* No column sum fell below zero or rose above 4,096.
* No crossing was held in any cycle from the walker's read of slot 0 to the
  last compare. A held crossing keeps usage and entries that no slot shows.

A slot with uncorrectable column counts is left out of the sums. Its release
returns nothing to the usage counters, so once it is released after the walker
read it the slot adds nothing to either side, and the pass is still trusted.
A slot that holds no crossing when the walker reads it comes to the audit as
zeros without an uncorrectable codeword, so an upset in it neither makes the
pass untrusted nor keeps a bank from the free-count check.

Usage reload
^^^^^^^^^^^^

In a trusted pass, a column whose usage counter differs from its sum is
reloaded with the sum. A reload that the audit issues in cycle r is written
into the usage counter at the end of cycle r+1, together with every admission
and usage return of that column in cycles r and r+1, so no update is lost.
Decisions see the reloaded usage from cycle r+2 on. The shared count is
changed in cycle r+1 by the difference between the new and the old usage above
the reserve of 64, so it stays equal to the sum over columns of usage above
the reserve. A column that matches is not written,
and an untrusted pass changes nothing. When nothing has been lost, no reload
takes place. The audit does not check the shared count itself, which is
recounted by admission after an upset as described under Counter upsets.

Usage that a release could not return because the slot's column counts were
uncorrectable is restored at the end of the first pass that starts after the
release, at the latest, unless a crossing was held during that pass. It is then
restored by the first later pass without a held crossing. It is restored at the end of the pass in progress when
the walker had not yet read that slot, or had read it as uncorrectable. At the
fastest scrub rate and the loss traffic a pass takes about 1,400 cycles.

Free-count check
^^^^^^^^^^^^^^^^

Every entry of a bank is in exactly one of these places: the free list, the
prefetch of free entries, a released list waiting for its splice, or a list of
the index. At the check the audit therefore requires, for each bank, that the free count,
the prefetched entries, the entries of released lists waiting for their splice
and the sum of the bank's list counts add up to exactly 1,024.

A bank that differs is quarantined in the cycle after the check and rebuilt
like a bank quarantined for any other cause. A bank that was quarantined or
sweeping at any time during the pass, or whose list codeword was uncorrectable
in a slot the walker read, is not checked, and no bank is checked in a pass
that is not trusted because a crossing was held. Such a bank is already out of
service or is being rebuilt, and its free count is set again by the relink
sweep. Under any traffic without upsets the check finds no difference.

Upsets that meet before a scrub
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two single flips that land in one word before the walker passes it make a
double error. With flips at a rate λ per cycle, spread evenly over W words, a
flip in a word of memory m waits on average T_m/2 for its walker, T_m being
the pass time of that walker. The expected number of such words in a run of D
cycles is

.. math::

    E = \frac{\lambda^2 D}{2 W^2} \sum_m W_m T_m

The sum runs over the bank data words (W_m = 4,096, T_m the data pass time),
the bank link words (4,096, the link pass time) and the index codewords (3,072,
six per slot, the index pass time), so W = 11,264. For one flip every 200
cycles over 20,000 crossings, λ = 1/200 and D = 160,000 cycles, so

.. math::

    E = \frac{2 \, (4096 \, T_{data} + 4096 \, T_{link} + 3072 \, T_{index})}{11264^2}

with the pass times in cycles. The formula takes only the walkers as rewriting
a word. Appends, splices, release clears and index read-modify-writes rewrite
words as well, so a run sees fewer such words on average.

========================= ============ ================
walker                    words        mean pass time
========================= ============ ================
data, each bank           1,024        1,176 cycles
link, each bank           1,024        1,584 cycles
index                     512 slots    1,404 cycles
========================= ============ ================

The pass times above were measured under the loss traffic at SCRUB_INTERVAL 0
(``make test``, case ``upset_target``). They give E = 0.25 per 20,000-crossing
run. Each walker has its own port, so its pass takes about the 1,024 steps
divided by the fraction of cycles that the traffic leaves free on that port.
The link port is busier than the data port because pops and splices use it
as well.

Lite build
~~~~~~~~~~

With SCRUBBER set to 0 no walker, audit or rebuild is placed. The scrub ports
of the banks and the index are idle, and SCRUB_INTERVAL is stored and read back
but has no effect. Single errors are corrected only on the way out and in
read-modify-writes. A quarantined bank stays out of service until the next
reset, and the pool capacity stays 1,024 lower for it. Usage that a release
could not return because of an uncorrectable column-count codeword is not
restored before reset either, and neither is a usage counter whose two
codewords were uncorrectable at once. The recount of the shared count after a
counter upset is part of admission and works as in the default build, so an
uncorrectable shared count refuses records above the reserve for the same 17
cycles and is then exact again. With TRIPLICATE set to 0
every triplicated register is a single copy and POINTER_DISAGREEMENTS stays
zero.

Reset
-----

The block has one reset, ``rst_n``, and every control register of the block
is in it. Memory words and data registers that are always written before they
are read are not reset. The table gives the outputs while ``rst_n`` is low.

============== ==================================================
output         during reset
============== ==================================================
ready          low
crossing       0
column_credit  all low
out_valid      low (``out_channel`` and ``out_data`` are not defined)
pready         low, so no APB transfer completes
pslverr        low
prdata         not defined
============== ==================================================

In the first cycle after reset the block is in phase 0 of crossing 0 with the
pointers at their reset values, the configuration and counters at their reset
values and all credit counters at zero. A write may complete in that cycle,
and a configuration write in it is in force from crossing 1. A read whose
first access cycle is that cycle completes in the second cycle after reset. A
read whose wait cycle is a reset cycle does not complete. Records,
triggers and output credits are not accepted until ``ready`` rises. After
reset, a record sent while ``ready`` is low is counted as a protocol error and
a trigger is counted as lost. Records and triggers offered while ``rst_n`` is
low are dropped without a count, and an output credit returned while ``ready``
is low is ignored. A reset in mid-traffic drops
every buffered record, queued trigger and queued service word. Senders must
zero their credit counts while ``ready`` is low.

Flow control and channel loads
------------------------------

The output link follows the virtual-channel flow control with credit
backpressure of *Improving GPGPU NoC Performance with Memory Controller
Placement Awareness*, sections 3.1 and 3.4. Each traffic
class has its own logical channel and credit counter on the one link, so a
word never leaves without space in the receiver's buffer of its class, and a
stalled event channel never holds back a service reply.

The column and bank arbitration are sized by the maximum-channel-load argument
of section 4.1 of the same study, applied to the many sources that converge on
few sinks here. The busiest channel is admission, where all 16 columns meet.

============================== ========================== ==========
channel                        traffic                    load
============================== ========================== ==========
admission (6 records/crossing) 4 records per crossing     0.67
admission (6 records/crossing) 4.75 records per crossing  0.79
one bank's writes              round robin over 4 banks   1/4 of admission
crossing reader                each triggered crossing    at most the admitted rate
output link, event channel     service saturated          at least 7/8 of the link
============================== ========================== ==========

With every column backlogged, round robin gives each column 6/16 of a record
per crossing. Overlapping windows send a record once per event, so a
sustained trigger rate above the link's word rate delays events and loses no
record until the trigger queue is full.

Test access
-----------

Tests can deposit upsets in the storage arrays and register copies below
``khb_top``. The arrays are the ``memory`` arrays of the RAM wrappers, the
``stored`` codewords of the coded registers and the ``copy`` arrays of the
triplicated registers.

===================================================== ========================================
path below khb_top                                    codeword
===================================================== ========================================
g_bank[b].u_bank.u_data_ram.memory[entry]             {check (7), record_t (40)}
g_bank[b].u_bank.u_link_ram.memory[entry]             {check (6), link_t (next 10, column 4)}
u_index.g_list[b].u_list_ram.memory[slot]             {check (7), list_t (head 10, tail 10, count 10)}
u_index.u_count_ram.memory[slot]                      {check (8), 16 column counts of 6 bits}
u_index.u_drop_ram.memory[slot]                       {check (6), drop mask (16)}
u_matcher.u_event_ram.memory[index]                   {check (7), data error (1), column (4), record_t (40)}
u_matcher.u_run_ram.memory[run]                       {check (6), length (9), truncated (16), error}
u_matcher.u_reader.u_slot_ram.memory[run]             six codewords, drop mask in the high bits, see below
u_matcher.u_trigger_queue.g_entry[i].u_entry.stored   {check (6), tag (8), crossing (9)}
u_matcher.u_trigger_queue.g_entry[i].u_binding        copy[0..2] of {window_less_one (2), first_run (7)}
u_admission.u_usage.g_usage[c].u_usage.stored         {check (6), usage of column c (13)}
u_admission.u_usage.g_usage[c].u_twin.stored          {check (6), usage of column c (13)}, second word
g_bank[b].u_bank.u_free_list.u_free_head.stored       {check (5), free-list head entry (10)}
g_bank[b].u_bank.u_free_list.u_free_tail.stored       {check (5), free-list tail entry (10)}
g_bank[b].u_bank.u_free_list.u_free_count.stored      {check (5), free count of bank b (11)}
u_admission.u_usage.u_shared.stored                   {check (6), shared count (13)}
u_admission.u_usage.u_shared_twin.stored              {check (6), shared count (13)}, second word
u_timebase.u_write_ptr.copy[i]                        write pointer copy i
u_timebase.u_trigger_ptr.copy[i]                      trigger pointer copy i
u_timebase.u_expiry_ptr.copy[i]                       expiry pointer copy i
u_timebase.u_phase.copy[i]                            phase copy i
u_release.held_count                                  crossings held and not yet returned, read only, not an upset target
===================================================== ========================================

A slot word kept by the reader is 280 bits, from the high bits down: the
drop-mask codeword {check (6), flag, drop mask (16)}, the column-count
codeword {check (8), flag, column counts (96)} and the list codewords of banks
3 to 0, each {check (7), flag, list_t (30)}. Each flag is set when the index
codeword of that field was read uncorrectable.

Codewords are systematic Hsiao codes with the check bits above the data, and
the all-zero word is a valid codeword of zero data. Data bit j has the j-th
odd-weight column of at least three ones, with columns ordered by weight and
then by value, and check bit i covers the data bits whose column has bit i set.
One flipped bit in a word is corrected and counted, and two are flagged. A pointer copy i is 0, 1 or 2 with
TRIPLICATE and 0 without it. An upset copy is rewritten from the majority at the
next edge. A timebase copy that differs is counted in POINTER_DISAGREEMENTS
once for every cycle in which any copy of the phase or the three pointers
differs. A binding copy of a trigger queue entry that differs is counted in
CORRECTED[10] instead, once for every cycle in which it differs.

Every copy of a triplicated register is written from the same next value at
every edge, and the logic sees the bitwise majority of the copies, formed by
one majority gate per bit. An upset in one copy is therefore outvoted at once.
A transient in a majority gate, or in the next-state logic behind it, is not
masked. If it is captured at an edge it is written into all three copies, and
the register keeps the wrong value, so a pointer or the phase can skip or
repeat and a binding can name the wrong runs. Voters per copy would not remove
this, because the next-state logic is single and their outputs would meet in
one gate again.

The platform's RAM macros do not define a read of a word that is written in
the same cycle. The read and write ports of every 1R1W wrapper (the index,
event buffer and run descriptor arrays above) therefore never address one word
in the same cycle. The checker ``khb_ram_checker``, bound to every wrapper,
fails the simulation if they do, from the first reset edge on and also during
reset. The simulation models return X for such a read, which Verilator turns
into a fixed random word, so a reliance on the old or the new word would show
in the tests even with the checkers left out.

The event buffer index is the buffer position modulo 256, and runs are written
in crossing order around it. The data-error bit is the uncorrectable flag of
the bank data word as it was copied, and a record word's own uncorrectable flag
is that bit or an uncorrectable read of the event buffer word.

Tests can read the counters below. A pass counter is 16 bits wide, starts at
zero after reset and wraps. It counts up in the cycle after its walker was
granted the last address of its memory, so the cycles between two counts are
the time of one pass. A meeting counter counts the cycles in which a scrub
correction on its way to the write-back meets another request on the same word.
The meeting counters exist only when the checkers are compiled. They start at
zero, count outside reset from the first reset on, keep their value through
later resets and saturate at 65,535.

====================================================== ==========================================================
path below khb_top                                     contents
====================================================== ==========================================================
g_scrubber.u_scrubber.g_bank[b].u_data_walker.passes   passes of the data walker of bank b
g_scrubber.u_scrubber.g_bank[b].u_link_walker.passes   passes of the link walker of bank b
g_scrubber.u_scrubber.u_index_walker.u_walker.passes   passes of the index walker
g_bank[b].u_bank.u_checker.read_meetings               corrections met by a read of the entry
g_bank[b].u_bank.u_checker.append_meetings             corrections met by an append to the entry
g_bank[b].u_bank.u_checker.splice_meetings             link corrections met by a splice onto the entry
g_bank[b].u_bank.u_checker.release_meetings            corrections met by the release of a list that starts or ends at the entry
====================================================== ==========================================================

Proof sizes
-----------

The entry proofs run on the harness ``khb_proof_harness`` (``dv/formal``),
which contains the timebase, admission, the crossing index, two banks with
their data and link walkers, release and the crossing reader with their
interfaces, and takes every other input from its ports. The entry ghost proofs
run on two banks alone, and the other proofs on harnesses of one or two units.
Every proof reads ``khb_pkg`` with ``KHB_PROOF_SIZE``
defined, which selects the proof sizes. The define changes only the base
constants below, and every other size is derived from them as in the default
build, so the 16 column reserves still equal one bank and the shared pool holds
the rest.
Without the define the package gives the default sizes, and the harness does
not elaborate. ``make formal-elab`` reads the harness at the proof size.

============== ======= =====
constant       default proof
============== ======= =====
NUM_BANKS      4       2
BANK_DEPTH     1,024   16
NUM_SLOTS      512     32
RESERVE        64      1
LATENCY_MAX    500     20
LATENCY_RESET  100     8
TRIGGER_DEPTH  32      4
NUM_RUNS       128     16
============== ======= =====

At the proof size the pool holds 16 entries, the slot deadline is 28,
crossing numbers and record stamps are 5 bits wide, and the reader keeps 16
slot words, four runs for each of the four triggers of the queue.
