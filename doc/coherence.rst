Coherence
=========

We run MESI across the two dies for coherent regions, one domain at a
time. Every line has one home, the die whose memory holds it.
The home is the ordering point and runs at most one coherent transaction
per line in its home transaction table. The snoop filter records only the
peer die's copy of lines homed here (``I``, ``S`` or ``U``). The home's own
cluster is not tracked, so a request from the peer always snoops the local
cluster, and a local request snoops the peer only when the filter shows a
peer copy.

Each domain's packets in each direction travel as one ordered,
exactly-once stream. The protocol relies on that order in three places. A
write-back or evict sent before a snoop answer reaches the home before it,
a grant sent before a snoop of the same line reaches the requester before
it, and an answer written (see `Snoop-shared to the peer`_) reaches the peer
before any later snoop or grant of the line.

Every coherent region belongs to one domain, so a domain's coherence
traffic never meets another domain's and everything below holds per
domain. The protocol is checked with two Murphi models (see `Models`_).

Normal operation
----------------

The cluster's coherent port carries read-shared, read-unique,
clean-unique, write-back and evict requests, and takes snoop-shared and
snoop-invalidate. A cluster keeps at most one request per line and drops a
clean line only with an evict. Stores hit ``E`` or ``M`` silently. Probes
are answered by the port and never reach the cluster.

The home reads and writes a line's filter entry only when a transaction
starts, in the transaction's own pipeline pass. The value it writes is
final, and no transaction writes the filter when it ends. Whatever is still
in flight for the line is held in its home transaction table entry. This
makes the filter a one-pass read-modify-write (see `Home pipeline`_).

.. list-table:: Home actions per request
   :header-rows: 1
   :widths: 22 38 40

   * - request
     - snoops
     - grant and filter
   * - local read-shared
     - snoop-shared to the peer if the filter shows ``U``, or
       snoop-invalidate when no answer buffer is free
     - ``S`` if the filter shows ``S`` or the peer was snooped shared,
       otherwise ``E`` (``S`` without write permission). Dirty data from a
       snoop-shared is written to memory. Dirty data from a
       snoop-invalidate is passed as ``M`` to a requester with write
       permission, otherwise written to memory first.
       Filter becomes ``S`` after a snoop-shared, ``I`` after a
       snoop-invalidate
   * - local read-unique, local clean-unique
     - snoop-invalidate to the peer if the filter shows ``S`` or ``U``
     - ``E``, or ``M`` with dirty data. Always with data. Filter becomes
       ``I`` if the peer was snooped
   * - peer read-shared
     - snoop-shared to the local cluster
     - ``S`` always. Dirty local data is written to memory and the local
       cluster keeps ``S``. Filter becomes ``S``
   * - peer read-unique
     - snoop-invalidate to the local cluster
     - ``E``. Dirty local data is written to memory. Filter becomes ``U``
   * - peer clean-unique
     - snoop-invalidate to the local cluster
     - unique without data if the filter showed the peer holding the line,
       otherwise ``E`` with data. Filter becomes ``U``
   * - peer write-back
     - none
     - memory write, filter becomes ``I``, tracker number returned
   * - peer evict
     - none
     - filter becomes ``I``, tracker number returned
   * - local write-back
     - none
     - memory write. A local evict ends at the port

A peer request for a line with no filter entry takes a free way of the
domain. If the domain's ways in the set are full, the victim's way moves to
the new line at once and the victim is back-invalidated under its own table
entry, so the new request does not wait for the back-invalidation.

The victim is often a line the peer read a moment ago, whose grant has not
left yet. We then let the new request go on and put the back-invalidation
behind that peer read, in the same table entry. The entry turns into the
victim's back-invalidation when the read has nothing left outstanding, and
only then is the snoop-invalidate queued. It therefore follows the grant in
the domain's stream, and the line still has one transaction at a time.

The home acts on a local snoop answer at the fixed snoop bound, counted from
the cycle the cluster takes the snoop, and waits for a peer snoop answer for
as long as the link takes. It sends a local request's
response to the port and keeps the line's table entry open until the port
has delivered that response to the cluster. It sends a peer request's grant
into the link and closes the entry once any dirty data it took is written,
because the stream keeps any later snoop behind the grant.

On the requester die the port issues a snoop from the link to the cluster
only after every coherent response of the domain that arrived before it has
been delivered.

Snoop-shared to the peer
------------------------

A local read-shared that finds the filter ``U`` leaves the peer a shared
copy. The home sends snoop-shared to the peer and writes ``S`` into the
filter in the same pass. The peer port downgrades its cluster's copy to
``S`` and answers clean for ``E``, dirty with the line for ``M``, and miss
when the cluster has already given the line up. The home writes dirty data
to memory and grants the local cluster ``S`` with it. A miss means the
peer's write-back or evict crossed the snoop, and the home takes it as it
does for any snoop. The local cluster still gets ``S``, and the filter stays
``S`` although the peer holds nothing (see `States`_).

The peer's ``S`` copy of dirty data is the one place where a die keeps data
that memory does not yet hold while the die itself has no dirty line. A
home die reset between receiving the dirty answer and writing it would
leave the peer reading a value that memory has lost. The peer port
therefore keeps each dirty snoop-shared answer in an answer buffer until the
home returns answer written. The home sends answer written once memory has
taken the data (its B), before the line's table entry closes. After a home
die reset the port resends every kept answer as an orphaned write-back.

The answer buffers are counted by the home. A snoop-shared takes one when
it is sent, and the home gives it back when a clean or miss answer arrives
or when it sends answer written. A local read-shared that finds no buffer
free sends snoop-invalidate instead, and the filter becomes ``I``. The
number of answer buffers per domain is a parameter that the port and the
home must agree on. The models use one.

For example, the peer holds line A in ``M`` with version 3 and memory holds
version 2. A local read-shared of A sends snoop-shared, and the filter
becomes ``S``. The peer cluster goes to ``S``, and the port sends a dirty
answer with version 3 and keeps a copy. The home writes version 3, sends
answer written and grants the local cluster ``S`` with version 3. The port
frees its copy when answer written arrives.

Messages
--------

Field widths not given here are those of the link format. Every packet
starts with the 5-bit opcode.

.. list-table:: Peer to home
   :header-rows: 1
   :widths: 24 76

   * - packet
     - fields
   * - read-shared, read-unique, clean-unique
     - tracker number (7), line offset (22), partition ID, AXI protection
       bits
   * - evict
     - tracker number, line offset, partition ID
   * - write-back
     - a data packet with tracker number, line offset and partition ID in
       beat 0 and the line in beats 1 to 4
   * - snoop answer
     - home transaction number, answer (miss, clean, dirty). A dirty answer
       is a data packet
   * - probe answer
     - home transaction number
   * - orphaned write-back
     - line offset, orphan buffer number, data. Sent only after a home die
       reset
   * - recovery done
     - none

.. list-table:: Home to peer
   :header-rows: 1
   :widths: 24 76

   * - packet
     - fields
   * - grant
     - tracker number, grant (``S``, ``E``, unique without data), returned
       tracker numbers. A data packet unless unique without data
   * - error
     - tracker number, status, returned tracker numbers. It has the size
       of the grant the allowed request would get (zero data for a read),
       so it leaves when that grant would
   * - done
     - up to two returned tracker numbers
   * - snoop-shared, snoop-invalidate
     - home transaction number, line offset
   * - answer written
     - home transaction number of a snoop-shared whose dirty answer memory
       has taken
   * - answer taken
     - none (tracker field zero). A home sends one only when a dirty
       answer taken without an answer buffer has waited a frame without a
       new slot of its domain. The peer ignores it, and only the link ack of
       its slot matters
   * - probe
     - home transaction number

The home transaction number is the line's entry number in the domain's home
transaction table. Returned tracker numbers ride in spare bits of grants
and errors (a valid bit and 7 bits each, two per packet). When numbers are
waiting and no response is due, the home sends a done packet.

States
------

.. list-table:: Requester, per line
   :header-rows: 1
   :widths: 30 70

   * - state
     - meaning
   * - ``I``, ``S``, ``E``, ``M``
     - stable
   * - ``I``, read pending
     - read-shared or read-unique sent. The tracker is freed when its
       response is delivered
   * - ``S``, clean-unique pending
     - a snoop can still take the copy (``I``, clean-unique pending). The
       grant then carries data, and a grant without data to a cluster in
       ``I`` is an error
   * - ``I``, release pending
     - write-back or evict sent. It completes at the cluster on link ack,
       and the cluster may then request the line again. Its tracker number
       stays in use until the home returns it
   * - ``S``, answer kept
     - a snoop-shared took the cluster's ``M``. The port keeps the dirty
       answer in an answer buffer until answer written arrives. The cluster
       sees only ``S``

.. list-table:: Home transaction table entry
   :header-rows: 1
   :widths: 22 78

   * - kind
     - phases
   * - local read
     - peer snoop or probe outstanding, then response queued at the port,
       closed when the port delivers it. After a dirty snoop-shared answer
       it also waits for the memory write and sends answer written
   * - peer read
     - local snoop or probe outstanding (answered at the bound), then grant
       sent. Stays open for the memory write of dirty local data or for a
       denied request's victim probe. When a later peer read has taken the
       line's way, it becomes the line's back-invalidation instead of
       closing
   * - back-invalidation
     - peer snoop outstanding, then a memory write if the answer was dirty
   * - recall
     - local and peer snoops outstanding, then a memory write if dirty
   * - write-back
     - memory write outstanding, closed at B
   * - evict
     - closed in its own pipeline pass

A line is also blocked while a write-back or evict for it is held at the
home: a local write-back from the moment the port stages it until its B, a
peer write-back or evict from its arrival in its remote entry, and an
orphaned write-back. No new transaction starts on a blocked line. An open
transaction that snoops the holder and gets a miss takes the held
write-back's data (or the evict) as its snoop answer instead.

A transaction that took data from the peer keeps its line closed after it
has finished, until the link has acknowledged the slot that carried the
peer's confirmation (``COH_DONE`` or answer written), or for any other dirty
answer the first new slot of the domain built after the take. Its response
is not delayed. See the hold rule under `Design rules`_.

.. list-table:: Snoop filter entry
   :header-rows: 1
   :widths: 18 34 48

   * - entry
     - table entry of the line
     - meaning
   * - ``I``, ``S``, ``U``
     - none
     - stable. ``S`` is a peer read-shared grant or a downgraded peer
       owner, ``U`` a peer read-unique or clean-unique grant
   * - ``S`` or ``U``
     - peer read
     - grant decided, not yet delivered
   * - ``S``
     - local read, peer snoop-shared outstanding
     - peer copy being downgraded. A peer write-back or evict crossing the
       snoop is taken when the miss arrives, and the entry stays ``S``
   * - ``I``
     - local read or recall, peer snoop-invalidate outstanding
     - peer copy being invalidated. A peer write-back or evict crossing the
       snoop is taken when the miss arrives
   * - ``I`` (way moved)
     - back-invalidation, or a peer read with a back-invalidation behind it
     - victim being invalidated, its way already holds the new line
   * - any
     - held write-back or evict
     - line blocked until written or merged

The filter is exact for ``U`` and may be stale for ``S``. A snoop-shared
that meets the peer's write-back or evict leaves ``S`` behind with no peer
copy, because the filter is written only when a transaction starts. Nothing
relies on an ``S`` entry being exact. A peer read may find ``S`` and is
served as if the entry were ``I``, except that the way is already held. A
local read-shared finds ``S`` and grants ``S`` where ``E`` would have done.
A local read-unique or clean-unique, a back-invalidation or a recall snoops
the peer, and a miss from a peer the filter showed ``S`` is accepted. A
peer clean-unique that finds ``S`` is granted without data, which is right
because the stale entry appears only after the peer's own release, and the
peer must read the line again before it can send a clean-unique. A ``U``
entry is never stale in this way, so a miss from a peer the filter showed
``U`` still needs a crossing write-back or evict.

Home pipeline
-------------

Each home turn gives the domain four cycles, used in a fixed order.

.. list-table:: Home turn
   :header-rows: 1
   :widths: 16 84

   * - cycle
     - operation
   * - 0, read
     - start a coherent read (local or peer)
   * - 1, write
     - a write-back (local, peer, orphaned) or the memory write of an open
       transaction's dirty data
   * - 2, no memory
     - a peer evict, or the start of one line's recall
   * - 3, configuration
     - initialization and the filter sweep after a peer reset

Snoop answers, responses and table entry closes happen in the table's
flops at any cycle and use no turn cycle. Within a domain the scheduler
picks any eligible operation for the cycle. An operation is eligible when
its line has no table entry and is not blocked. A memory write of an open
transaction is always eligible in the write cycle.

.. list-table:: Pipeline of one operation
   :header-rows: 1
   :widths: 14 86

   * - stage
     - action
   * - 0
     - table lookup and entry allocation, filter set read
   * - 1
     - filter data, forwarded from the write in stage 2 and from the write
       completed in the previous cycle, newest first. Decision, victim
       check and victim entry allocation (or a mark on the victim's open
       peer read), or cancel. The victim check sees an allocation made in
       stage 0 in the same cycle
   * - 2
     - filter write, memory read or write issued, snoops issued

The filter RAM reads before it writes in a cycle. The forwarding in stage 1
is the only bypass and the victim cancel the only stall. Because a line's
reads and writes are serialized by the table, a read is never issued while a
write of the same line waits for its B.

Throughput with filter evictions
--------------------------------

A peer that reads line after line of full filter sets makes every read-shared
back-invalidate one of the domain's own earlier lines. For each such line the
home sends the peer two packets in the domain's stream: the grant with data,
which fills a data slot, and the snoop-invalidate of the victim, a header
packet. With the slot format of the requirements alone, a domain with k slots
per frame carries at most L lines per frame with L + L/5 <= k, which is 83%
of k/80 lines per cycle, below the 95% asked.

The link format therefore lets a data slot carry the next header packet of
the domain's stream in short form beside its data packet (see the link format
in the interface specification). The snoop-invalidate rides in a grant's data
slot, so a stream of grants and back-invalidations needs one slot per line.
For a snoop to ride, it must be queued right behind a grant, so the home
offers a waiting peer snoop ahead of its responses in the rotation cycle after
it pushed a data response. The snoop of one line then usually rides with the
grant of an earlier line, which is harmless because only the order within the
stream matters. In the other direction the read requests and the clean snoop
answers are two header packets per line, 2/5 of a slot.

Two more limits come with the higher rate. A domain may have at most
``PeerSnoopLimit`` peer snoops outstanding, and the snoop round trip (the
home's queue, the link in both directions, the cluster's snoop bound and the
answer's slot) is about 150 cycles unloaded and 250 cycles with the grant
stream queued ahead of the snoop. At 9 slots, the most a domain may hold, a
domain needs 0.107 lines per cycle, so about 27 snoops in flight, and
``PeerSnoopLimit`` is 32. With the former limit of 16, domain 1 kept nearly
all its snoops outstanding and was held below the link bound. The home turns
cover the rate as before: a read with a back-invalidation uses one read cycle
of a turn, and each domain has at least as many home turns as slots per frame
(4, 10, 4 and 2 against 4, 8, 3 and 1).

The test ``coh_perf_throughput`` first fills the domain's ways of every set
it will use, then reads new lines of those sets, so every grant in the window
back-invalidates a line. It checks that the number of back-invalidations
equals the number of reads. Over its window of 4,800 cycles the domains reach
these rates with the default tables:

.. list-table:: ``coh_perf_throughput``, % of k/80
   :header-rows: 1

   * - domain
     - slots
     - ways
     - without evictions
     - with an eviction behind every grant
   * - 0
     - 4
     - 3
     - 100
     - 100
   * - 1
     - 8
     - 6
     - 100
     - 100
   * - 2
     - 3
     - 4
     - 100
     - 100
   * - 3
     - 1
     - 3
     - 100
     - 100

A first version reached 94% in domain 1 and 99% in domain 2. The link
monitor counted domain 1's slots from die 1 over the window: 331 data slots
with a riding snoop, 120 without a rider, 29 header slots that carried 116
snoops and no null slot. The 29 header slots were the missing 6%. They were
runs of snoops in ``lc_home_coh_tx``, which went ahead of the grants once
five snoops waited, so the grants behind a run found no snoop to take. A run
now waits while a data response is on offer, and its snoops ride behind the
grants one by one. With that, domain 1's slots from die 1 in the window are
all data slots with a riding snoop.

When the peer's cluster has modified every line it reads, each
back-invalidation is answered with data, so the requester sends a dirty
answer and a read per line, a data packet and a header packet. One slot per
line in that direction needs the read to ride in the answer's data slot, so
``lc_trk`` queues a read right behind a dirty answer and, while the port owes
an answer after a dirty one, holds its reads until then. Without the hold, a
domain with trackers to spare filled its transmit queue with reads whenever
no answer was ready, the answers that arrived meanwhile went in back to back
without riders, and the reads took header slots. The gaps in that stream
also left the home with snoops and no grant to ride in. Domain 1 reached
83% of k/80 and domain 2 92%, while domains 0 and 3, whose trackers pace
the reads behind the answers, reached 100%.

The test ``coh_perf_dirty`` streams read-uniques from one die to lines homed
on the other and stores to each line, so every grant in its window of 3,200
cycles back-invalidates a modified line. Every domain now reaches 100% of
k/80 (0.0500, 0.1000, 0.0375 and 0.0125 lines per cycle), counted both as
grants and as dirty answers, and every slot of the window in both
directions is a data slot with a riding packet.

Crossings
---------

The table gives what each side does when messages for one line cross on
the link or are held up.

.. list-table:: Crossing messages
   :header-rows: 1
   :widths: 28 36 36

   * - crossing
     - requester side
     - home
   * - home snoop meets a peer write-back or evict of the line
     - the cluster answers miss. The write-back was sent first, so it is
       already at the home. A snoop-shared's answer buffer is freed
     - the miss takes the held write-back's data or the evict, returns its
       tracker number and finishes the transaction with it. After a
       snoop-shared the filter stays ``S``
   * - snoop-shared meets a peer clean-unique
     - the filter showed ``U``, so the clean-unique was granted before the
       snoop-shared left. The port delivers the grant first and the cluster
       goes from ``E`` to ``S``
     - nothing. A clean-unique not yet started finds the filter ``S`` and
       no snoop-shared is sent
   * - answer written meets a later snoop or grant of the line
     - answer written arrives first and frees the buffer
     - sends answer written before the entry closes, so every later
       transaction's packets follow it
   * - local snoop meets a local write-back staged after the transaction
       started
     - the cluster answers miss at the bound
     - the miss takes the staged data. A write-back staged before the
       transaction started blocks it instead
   * - back-invalidation meets the same domain's clean-unique on the victim
     - the cluster gives up ``S`` and keeps clean-unique pending
     - the clean-unique waits for the victim's entry, finds the filter
       ``I`` and is granted with data
   * - snoop answer lost to a CRC error
     - replayed by go-back-N in the domain's own slots. A dirty
       snoop-shared answer also stays in its answer buffer
     - waits. There is no home-side timeout for a peer snoop
   * - link down, for any time, with coherent messages in flight either way
     - nothing times out. The session resumes at the next link-up and
       replay delivers every message once, in order
     - the same. A transaction waiting for a snoop answer, a grant or
       answer written simply waits longer
   * - back-invalidation or recall of a line left ``S`` with no peer copy
     - the cluster answers miss
     - accepts the miss, because the filter showed ``S``
   * - peer die reset with a snoop-shared outstanding or its dirty answer
       not yet written
     - the answer buffers are lost with the die
     - answers the snoop as a miss, writes any dirty data it already has
       and sends no answer written
   * - home die reset with a kept answer
     - resends the kept answer as an orphaned write-back, whether or not
       the home had received it
     - a transaction that snoops the line in recovery takes the held
       orphaned write-back whatever the answer, because the peer's ``S``
       copy answers clean
   * - snoop arriving behind the data response it follows
     - the port delivers the response first, then issues the snoop
     - nothing. On the home die the local response is delivered before
       the entry closes
   * - write-back or evict acknowledged by the link before the home has
       written it
     - the cluster's request completes, the tracker number stays in use
     - the remote entry is used until the write or merge, then the number
       is returned
   * - denied coherent request
     - a probe is answered by the port at the snoop bound, the cluster
       never sees it
     - reads the filter and writes nothing. Each snoop the allowed request
       would send goes out as a probe, and the response leaves at the
       allowed time
   * - requests and snoop answers with the domain's replay buffer full
     - both wait for room. Acks always free it, so a snoop answer never
       waits on a request
     - nothing

Design rules
------------

The protocol rests on the rules below, each given with its reason.

#. The filter is read and written only when a transaction starts. Every
   transient condition lives in the line's home transaction table entry.
   This makes each filter access one pipeline pass with a fixed write
   cycle. The price is that an ``S`` entry can outlive the peer's copy,
   which is safe because nothing relies on ``S`` being exact (test
   ``coh_shared_snoop_meets_evict``).
#. A local read-shared downgrades a peer owner with snoop-shared, and both
   dies keep ``S``. The filter becomes ``S`` at the start, and dirty data
   in the answer goes to memory. The peer port keeps a dirty snoop-shared
   answer in an answer buffer until the home returns answer written, which
   the home sends after the memory write and before the entry closes.
   After a home die reset the port resends the kept answer as an orphaned
   write-back, so the peer's ``S`` copy never holds data that memory has
   lost (test ``coh_home_reset_after_shared_snoop``). When no answer buffer
   is free the home invalidates the peer instead (test
   ``coh_answer_buffers_full``).
#. A peer read-shared is always granted ``S``. The filter value written at
   the start must be final, and the home cannot know before the local snoop
   answers whether the local cluster keeps a copy. The peer upgrades with a
   clean-unique, which needs no data.
#. A local clean-unique is served like a read-unique, with data. The home
   does not track its own cluster, so it cannot tell whether a crossing
   snoop took the copy. The data equals the cluster's copy whenever the
   copy is still there.
#. A peer clean-unique is granted without data only if the filter showed
   the peer holding the line when it started. Otherwise the peer lost the
   copy to a snoop or a back-invalidation and gets data.
#. Dirty data crosses the link only in write-backs, snoop answers and
   orphaned write-backs, never in a grant. When a peer read finds the local
   cluster dirty, the home writes memory and grants ``S`` or ``E``, and the
   line stays blocked until the B. A lost grant therefore never loses data.
   The local cluster gets dirty peer data as ``M`` if the peer was
   invalidated and the cluster has write permission. After a snoop-shared,
   or without write permission, memory is written and the cluster gets
   ``S``. The entry then stays open until the B, even if the port has
   already delivered the response (test
   ``coh_shared_answer_write_after_delivery``). Ownership (``E`` or ``M``)
   is only granted to requesters with write permission, so a write-back
   from a legitimate owner is never denied.
#. A write-back or evict blocks its line from the moment it is staged (local)
   or received (peer) until it is written or merged. A peer miss for a line
   the filter shows ``U`` can only mean a crossing write-back or evict,
   which has already arrived. The home treats any other miss for a ``U``
   entry as an error outside recovery. A miss for an ``S`` entry is
   accepted, because ``S`` may outlive the copy (test
   ``coh_stale_shared_entry_miss``).
#. A back-invalidation victim must have no open transaction and no held
   write-back, or else an open peer read that has passed its pipeline. In
   the second case the back-invalidation waits in the read's entry until the
   read has nothing outstanding, which keeps one transaction per line and
   puts the snoop behind the grant. In every other case the request is
   cancelled in its pipeline and retried in a later turn. A cancelled
   request keeps nothing of its first attempt. Its line has no transaction
   until the retry starts, so a write-back or any other write of the line
   can reach memory in between, and the retry therefore reads memory again
   as a new request would.
#. A recall holds new coherent requests to the page from its start until
   the new tag applies. Held write-backs are written under the old tag
   first. In recovery mode the recall snoops the peer for every line.
#. The APB write that starts a recall completes in the usual fixed time and
   the recall runs in the background, in the owning domain's turns. A status
   bit shows it in progress, and a further tag write is refused with PSLVERR
   until it ends. APB latency therefore never depends on a domain's traffic
   or on the link being up.
#. Only a die reset starts a new session. A link-down timeout completes
   non-coherent requests with SLVERR, but it drops nothing, and the next
   link-up resumes the session, so every coherent message of both dies is
   delivered exactly once and in order by replay. Coherent requests have no
   timeout and end early only at a die reset. A new session at the timeout
   would drop grants, snoops, answers, done packets and answer written with
   the replay buffers, and sending each of them again would need duplicate
   rules at both ends (test ``coh_session_timeout_dirty_answer``).
#. When the peer die resets, the home drops the peer's reads, answers the
   peer's outstanding snoops and probes as misses, writes the peer's held
   write-backs and clears the domain's filter entries. A read already in
   progress finishes its memory side, writes any dirty data it collected
   and drops its response. The peer's answer buffers are gone, so the home
   counts them all free and sends no answer written for a snoop of the old
   peer (test ``coh_peer_reset_answer_written``). The clearing sweep cancels
   filter writes still in the pipeline.
#. When the home die resets, the surviving peer completes its reads that
   have no response with SLVERR. It sends again the write-backs and evicts
   whose tracker numbers the home has not returned. It sends the dirty
   snoop-invalidate answers whose link slots the home had not acknowledged,
   and every kept snoop-shared answer, as orphaned write-backs. The reset
   die's home starts none of them until its software has written the tables
   and set
   ``HOME_CTRL.enable``, and it has a place for every orphaned write-back the
   peer can send. The reset die's home runs in recovery mode until recovery
   done arrives. In recovery mode every local coherent request
   invalidates the peer, misses without a held write-back are accepted, and
   untracked write-backs, evicts and orphaned write-backs are accepted. A
   transaction that snoops the peer takes a held orphaned write-back of the
   line whatever the answer, because the ``S`` copy behind a kept answer
   answers clean (test ``coh_orphan_meets_clean_answer``). Each transaction
   remembers whether it started in recovery, so a recovery done overtaking
   its snoop answer does no harm. The survivor's software cleans and
   invalidates its copies of the reset die's lines and makes no coherent
   read of them until it sets recovery done. The port sends recovery done
   once its trackers are free.
#. A home that has taken data of a line from the peer keeps the line closed
   until the peer holds the confirmation that lets it drop its copy. That is
   ``COH_DONE`` for a write-back, merged or not, answer written for a kept
   snoop-shared answer, and for any other dirty answer the domain's next new
   slot toward the peer, whose acknowledgement field covers the answer's
   slot (an answer taken when the domain has sent nothing for a frame). The
   hold ends when the link acknowledges the slot that carried the
   confirmation. Until then, requests of the line from either die, peer
   write-backs and evicts, the home's own write-back and a recall all wait,
   and a held local write-back also waits while a peer write-back of its line
   is held. Whatever the survivor resends after a home die reset is
   therefore never older than a write that reached memory. A peer die reset
   ends every hold at once, and a link outage only makes it longer (tests
   ``coh_resend_wb_d0`` and ``coh_resend_merged_wb``).
#. A die reset loses only the dirty data held on that die. For the home die
   that is its own cluster's dirty lines and write-backs not yet in memory,
   and snoop-invalidate data it had received and not yet written once the
   link had acknowledged the answer's slot. Write-backs from the peer are not
   lost, because the survivor keeps them until ``COH_DONE``, which the home
   sends after the write. Snoop-shared data is not lost either, because the
   survivor keeps it until answer written. The newest version of a line can
   therefore be lost while the survivor resends an older one, which then
   becomes the line's last write. For example, a snoop miss passes the
   peer's write-back of version 1 to the home's cluster, which writes
   version 2, and its write-back of version 2 waits behind the hold. After a
   home die reset memory ends with version 1 from the resend. For the peer
   die the loss is the peer's own dirty lines, unsent write-backs and unsent
   snoop answers. The models allow exactly these losses and no others.

Hazards
-------

The six hazards below are easy to miss. Each has its own directed test.

A tracker number must not be reused too early. Write-backs and evicts
still complete at the cluster on link ack, which keeps the home's
non-memory cycle free of completions. The tracker number, though, stays in
use until the home has written or merged the write-back, or taken the
evict, and returned the number in a response or done packet. A remote
entry is therefore never overwritten (test ``coh_wb_tracker_reuse``).

A peer snoop must not overtake a local grant or write-back. A local read's
table entry stays open until the port has delivered its response, so a
later peer request cannot snoop the cluster before it has the line. A local
write-back blocks its line from staging until its B, and one staged after a
transaction started is taken by that transaction's snoop miss (tests
``coh_local_grant_vs_peer_snoop`` and ``coh_local_wb_vs_peer_snoop``).

A write-back must not be denied after a recall. From the start of a recall
no new coherent request to the page starts until the new tag applies, so
no line of the page can be granted under the old tag after it was
recalled. Label, partition and region table switches recall the affected
pages the same way before the switch epoch, which is not modelled (test
``coh_recall_read_unique_wb``).

A shared copy must not hold data that memory has lost. After a
snoop-shared of an ``M`` line, the peer's ``S`` copy and the dirty answer
hold the same new data, and memory has it only after the home's write. A
home die reset in between would leave the peer reading data that no longer
exists. The peer port keeps the answer until answer written and resends it
as an orphaned write-back after the reset, and a transaction in recovery
takes a held orphaned write-back even when the peer's copy answers clean
(tests ``coh_home_reset_after_shared_snoop`` and
``coh_orphan_meets_clean_answer``).

Dirty snoop data must not be lost to a home die reset. A dirty answer that
has entered the transmit queue is lost if the home die resets before it
arrives, so the peer port holds its line until the link acknowledges the
slot that carried it. After a home die reset the home's transaction is
gone, so the survivor sends each unacknowledged dirty answer as an orphaned
write-back (test ``coh_home_reset_dirty_answer``). A link failure alone
loses nothing, because the session resumes and replay delivers the answer
(test ``coh_session_timeout_dirty_answer``).

Resent data must not overwrite a later write. The survivor of a home die
reset resends what it has no confirmation for, and the old home may already
have written that data. If the line were free again at that point, the
home's own cluster could read it, write it and write it back to memory
before the confirmation reached the peer, and the resend would then put the
older version back over the newer one. A snoop miss that passes a held peer
write-back to the local cluster opens the same window. The home therefore
keeps the line closed until the link has acknowledged the confirmation's
slot, and a local write-back waits behind a held peer write-back of its line
(tests ``coh_resend_wb_d0``, ``coh_resend_wb_d1``,
``coh_resend_dirty_answer`` and ``coh_resend_merged_wb``).

Models
------

Two Murphi models in ``dv/murphi`` are run by ``make model``
(``dv/murphi/run_models.sh``) with the Debian package of rumur. The script
generates each verifier in ``$(BUILD)/murphi`` for two threads
(``MURPHI_THREADS`` sets another count), compiles it with
``cc -O2 -mcx16`` and fails on any error,
deadlock, timeout past 300 s or unparsed result. Both models check
the following properties:

- single writer or several readers per line,
- every copy and every read holds the last write (data is a version
  number),
- memory holds the last write whenever no dirty copy exists,
- the filter covers every peer copy,
- freedom from deadlock.

A message that a state does not expect is an assertion failure.

A die reset may lose the dirty data that the reset die held, and nothing
else (see `Design rules`_). For each line whose dirty data the reset die
held, the model then takes the newest version left anywhere, memory
included, as the line's last write. A resend that is older than a write
already in memory therefore still fails.

The protocol model has two dies, one home, two lines on one page, one
filter way (so a second line forces a back-invalidation), two tracker
numbers, one answer buffer, the local cluster and port on the home die,
the peer cluster and port with its kept answers, and the domain's ordered
stream each way. In the outage run both streams lose slots and replay them
by go-back-N, and an outage stops both streams, loses the slots on the wire
in both directions and ends with the session resumed, so both sides replay
from their oldest unacknowledged slot. Coherent messages have no timeout, so
one outage stands for an outage of any length, the link-down timeout
included. The other runs deliver both streams in order without loss. A loss
only delays a stream that stays in order, and their free delivery order
already covers any delay, so they lose no behaviour by it and save the count
of slots sent. Each cluster issues a bounded number of read and upgrade
requests. Every run therefore ends, and a state where nothing can fire must
be quiet. The model runs in six configurations, each cut down until it
finishes within the script's five minutes on a loaded machine.

.. list-table:: Protocol model configurations
   :header-rows: 1
   :widths: 14 43 43

   * - run
     - sizes
     - left out
   * - base
     - three read or upgrade requests per cluster, one write per line
     - a second write to a line, tag writes, resets, slot loss and outages
   * - buffers
     - as base with two filter ways, so both lines can be owned by the peer
       and a second snoop-shared finds the answer buffer taken
     - a second write to a line, tag writes, resets, slot loss and outages
   * - recall
     - two requests per cluster, one write per line, one page tag write to
       read-only or no access
     - a third request, a second write to a line, resets, slot loss and
       outages
   * - reset
     - two requests per cluster, one write per line, one reset of either die,
       and one page tag write to no access, allowed only during recovery
       after a home die reset
     - a third request, a second write to a line, a read-only tag, a recall
       outside recovery, slot loss and outages
   * - outage
     - two requests per cluster, two writes per line, slot loss in both
       directions, and one link outage that resumes the session
     - a third request, tag writes and resets
   * - resend
     - two requests per cluster, two writes per line, and one reset of
       either die
     - a third request, tag writes, slot loss and outages

The resend run checks the hold after peer data (see `Design rules`_).
After a home die reset the model's survivor resends every write-back and
evict whose ``COH_DONE`` it has not received, every kept snoop-shared answer
and every dirty answer still on the link. The home keeps a line that took
peer data closed until the packet with its confirmation is delivered. The
constant ``HOLD_UNTIL_CONFIRMED`` leaves the hold out. We check that by hand
on a copy of the model with the resend run's sizes, outside ``make model``.
Without the hold the run fails on "memory holds the last write unless a
dirty copy exists" with the 21-step sequence of ``coh_resend_wb_d0`` (see
`Tests from the models`_). On one thread it stops there after 212,338
states in 8 s. Two threads stop earlier, after a count that differs from run
to run.

Two parts of the hold never change what the model reaches, and we keep them
only to match the RTL. Delivery stands for the link ack, so the peer drops a
dirty snoop-invalidate answer the moment the home has it, and the hold
behind answer taken has nothing to protect (607,083 states and no error
without it). In the model, answer taken stands for the domain's next new
slot toward the peer. The snoop miss of the model frees the peer's
write-back when it takes the data, so a local write-back never finds one
held (648,669 states with or without that wait). The directed test
``coh_resend_dirty_answer`` covers the first part.

The pipeline model runs the home pipeline cycle by cycle with a two-turn
calendar, both turns owned by the domain, and the same clusters and streams
around it. It keeps the filter set, the home transaction table and the
pending entries, sends snoop-shared for a local read-shared that finds
``U``, and checks at every stage 1 that the forwarded filter value equals
the value after every earlier decision. Freedom from deadlock
is checked as a liveness property (a quiet state is reachable from every
state).

.. list-table:: Results of ``make model``
   :header-rows: 1
   :widths: 24 12 20 20 24

   * - run
     - result
     - states
     - rules fired
     - time, two threads (s)
   * - protocol base
     - pass
     - 1,154,467
     - 4,157,628
     - 24
   * - protocol recall
     - pass
     - 999,232
     - 4,029,670
     - 23
   * - protocol buffers
     - pass
     - 892,916
     - 3,100,495
     - 23
   * - protocol reset
     - pass
     - 1,509,731
     - 6,290,027
     - 45
   * - protocol outage
     - pass
     - 1,169,652
     - 5,026,027
     - 31
   * - protocol resend
     - pass
     - 648,669
     - 2,454,562
     - 16
   * - pipeline
     - pass
     - 944,290
     - 3,335,557
     - 54

Times are the verifiers' own, without generation and compilation, from one
run of ``make model`` with ``MURPHI_THREADS=2`` on an 8-core machine whose
load average other builds held between about 9 and 16. The whole script
took 7 minutes, most of it in rumur and the compiler (rumur 2025.02.02, gcc
12). The protocol runs changed with the resends and the hold (the reset run
had 1,225,618 states before). The unchanged pipeline model took 135 s in an
earlier run at a load average of 35 to 60, about 2.5 times as long as here,
so at that load the slowest protocol run should still take about two
minutes. With two writes per line the buffers run reached the 300 s limit
after 1.2 million states at that load.

Both models cover one domain, because no other domain can touch its lines or
ways. The protocol model gives each cluster a bounded number of reads and at
most two writes per line, models one tag write and one reset, and merges the
link ack with delivery, so a sender frees a slot and a home ends a hold when
the packet is delivered. Slot loss and the outage are only in the outage
run, which has no die reset and no tag write. Two writes to a line are only
in the outage and resend runs, with two requests per cluster, because the
base, buffers and recall runs with them (5,609,717, 4,255,265 and 4,013,319
states) no longer finished within five minutes on the loaded machine. A
stale write-back that overwrites a newer one therefore has no run with three
requests per cluster or a tag write. On a lightly loaded machine the resend
run passed with a third request in 239 s (10,333,159 states), and with the
reset run's tag write in 85 s (3,804,927 states), both too close to the
limit under load. One line with three or four requests per cluster takes
seconds, but has no back-invalidation, so the resend run keeps two lines. An
outage together with a die reset does not finish within five minutes (the
reset run with an outage and to-peer loss had passed 2.8 million states at
285 s), so a reset during an outage is left out. The local snoop is one step
at some time after issue, and memory acts at once. A home die reset after a
peer read's grant has left and before the B of the dirty local data it
carries is therefore not modelled. The reset run only recalls during
recovery, so a recall meeting a reset in other orders is left out. Each run
has at most one reset, so a second home die reset while the orphaned
write-backs of the first are in flight is left out. The reset run has one
filter way and never reaches the answer buffer limit. The home never waits
for room in the to-peer stream, which holds five packets. The pipeline model
leaves out clean-unique, local denials, the recall, both resets and the
filter sweep, link loss and tracker numbers (its remote entries are indexed
by line). It always finds an answer buffer free and leaves out answer
written, which matter only to the buffer count and to a home die reset. It
uses one write per line, four read requests in all, a snoop bound of two
cycles and memory that answers in one cycle. Table switch handovers,
semaphores, non-coherent traffic and partial writes are outside both models.
Neither model has the back-invalidation that waits behind the victim's own
peer read.

Tests from the models
---------------------

Each sequence below is a counterexample that the models report when the
rule in the last column is left out. All of them become directed tests of
the top-level testbench, together with three that no model reports. The
first is ``coh_session_timeout_dirty_answer`` (a dirty snoop answer in the
replay buffer when the link times out). It checks that the session resumes,
which the model takes as given, because in the model an outage only delays.
The second is ``coh_peer_reset_stale_filter_write`` (a local
read-shared reads the filter as ``S``, the peer die resets, and the read
writes ``S`` back when it ends). It tests rule 1 at the filter sweep. The
protocol model accepts the stale ``S`` it leaves, because an ``S`` entry
may outlive the peer's copy, and the pipeline model has no resets. The
third is ``coh_resend_dirty_answer`` (the home takes a dirty
snoop-invalidate answer, its cluster writes the line back before the
answer's slot is acknowledged, and the home die resets). In the model the
ack comes with delivery, so the peer never resends an answer the home has.

.. list-table:: Directed tests from the models
   :header-rows: 1
   :widths: 30 46 24

   * - test
     - sequence
     - rule that fixes it
   * - ``coh_snoop_answer_replay_full``
     - peer requests fill the domain's replay buffer, then a home snoop
       arrives and its answer has no room
     - requests and snoop answers wait for room
   * - ``coh_recovery_done_crosses_snoop``
     - after a home die reset a local read snoops the peer, the peer sends
       recovery done and then a miss, and the home sees the miss outside
       recovery
     - a transaction remembers it started in recovery
   * - ``coh_home_reset_after_shared_snoop``
     - the peer holds ``M``, a local read-shared downgrades it to ``S``,
       the home die resets before writing the dirty answer, and the peer's
       ``S`` copy differs from memory
     - dirty snoop-shared answer kept until answer written
   * - ``coh_orphan_meets_clean_answer``
     - the home die resets with a kept answer, a local read in recovery
       snoops the peer before the orphaned write-back arrives, the peer's
       ``S`` copy answers clean, and the read returns stale memory
     - a held orphaned write-back is taken on any answer
   * - ``coh_peer_reset_answer_written``
     - a local read-shared snoops the peer shared, the peer die resets, the
       read finishes with dirty data from a held write-back, and the new
       peer gets answer written for a buffer it never had
     - no answer written after a peer reset
   * - ``coh_answer_buffers_full``
     - the peer owns both lines in ``M``, a local read-shared of one gets a
       dirty answer, and a local read-shared of the other sends a second
       snoop-shared before answer written, with one answer buffer
     - snoop-invalidate when no answer buffer is free
   * - ``coh_shared_snoop_meets_evict``
     - a snoop-shared crosses the peer's evict, the filter stays ``S``, and
       the peer's next read-shared of the line finds the entry
     - a peer read may find ``S``
   * - ``coh_stale_shared_entry_miss``
     - a snoop-shared crosses the peer's evict, the filter stays ``S``, and
       a local clean-unique's snoop-invalidate misses with nothing on its
       way
     - a miss for an ``S`` entry is accepted
   * - ``coh_recall_in_recovery``
     - after a home die reset a tag write recalls the page, the recall
       trusts the empty filter, and the peer's untracked ``M`` is written
       back under the new tag and denied
     - in recovery the recall snoops the peer for every line
   * - ``coh_wb_tracker_reuse``
     - a write-back is acked, its tracker number is reused before the home
       has written it, and the new request lands on the occupied remote
       entry
     - tracker numbers held until returned
   * - ``coh_local_grant_vs_peer_snoop``
     - a local read-unique is granted, a peer read-unique snoops the local
       cluster before the grant is delivered, and both clusters own the
       line
     - entry open until the local response is delivered
   * - ``coh_local_wb_vs_peer_snoop``
     - a local write-back is staged, a peer read starts, the local snoop
       misses, and the peer reads stale memory
     - staged write-back blocks the line or is merged
   * - ``coh_snoop_overtakes_response``
     - a peer read's grant waits at the port, a later home snoop reaches
       the cluster first and misses
     - snoop after earlier responses
   * - ``coh_clean_unique_after_copy_lost``
     - a peer clean-unique waits while a back-invalidation or a local
       read-unique takes the peer's copy, and is then granted without data
     - grant with data unless the filter showed the copy
   * - ``coh_snoop_meets_peer_wb``
     - a home snoop crosses the peer's write-back or evict of the same line
       and the miss is taken as clean
     - the miss takes the held write-back
   * - ``coh_recall_read_unique_wb``
     - a peer read-unique of an already recalled line is granted under the
       old tag and its write-back is denied under the new one
     - requests held during the recall
   * - ``coh_home_reset_dirty_answer``
     - a dirty snoop answer sits in the replay buffer when the home die
       resets
     - resent as an orphaned write-back
   * - ``coh_resend_wb_d0``, ``coh_resend_wb_d1``
     - the peer writes a line back, the home writes it and sends
       ``COH_DONE``, the home's cluster reads the line, writes it and writes
       it back before ``COH_DONE`` arrives, the home die resets, and the
       resent write-back puts the older version in memory
     - line held until the confirmation is acknowledged
   * - ``coh_resend_merged_wb``
     - a local read-unique snoops the peer while the peer's write-back is on
       its way, the miss passes the write-back's data to the local cluster,
       which writes the line and writes it back before ``COH_DONE`` arrives,
       and the home die resets
     - line held after a merged write-back until ``COH_DONE`` is acknowledged
   * - ``coh_shared_answer_write_after_delivery``
     - a local read-shared takes a dirty snoop-shared answer, the port
       delivers the response while the memory write is in the pipeline, and
       the entry closes under the write
     - entry open until the memory write's B
   * - ``coh_filter_back_to_back``
     - two operations on the same set in consecutive cycles, the second
       reading the filter before the first has written it
     - stage 1 forwarding
   * - ``coh_victim_busy``
     - a peer read picks a victim whose line has an open transaction
     - cancel and retry in a later turn

Leaving out only the hold until answer written gives one more sequence,
which no directed test covers yet. A local read-shared takes the peer's
dirty snoop-shared answer, and the peer evicts its ``S`` copy before answer
written arrives. The evict sets the filter to ``I``, so the home's cluster
upgrades with a clean-unique that does not snoop the peer, writes the line
and writes it back. The home die then resets, and the kept answer's
orphaned write-back puts the older version in memory.
