lc_home
=======

``lc_home`` serves every access to the memory of this die, from the local
cluster (through ``lc_trk``) and from the peer (through the link). Requests of
each domain wait in that domain's own queues and are started only in the
domain's home turns. A turn gives its owner one read start in turn cycle 0 and
one write start in turn cycle 1. Every start sends a label check to
``lc_label``. A read's AR goes out in the start cycle and its label result is
applied when the data is complete. A write's AW and W beats go out three cycles
after the start, when its label result arrives, so a denied write is sent with
every strobe low. Finished operations wait in per-domain response queues and
leave on the rotation channels to ``lc_trk`` and to the transmit queues.

The unit is split into a top level and six children.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``lc_home``
     - Calendar, candidates, start, AR, label check pipe, write arrival order
   * - ``lc_home_local``
     - Local read and write queues, local write line RAM
   * - ``lc_home_remote``
     - Remote entries and lists, pending write masks, remote write line RAM
   * - ``lc_home_rdbuf``
     - Read line buffer and the per-ID read state
   * - ``lc_home_wrpath``
     - Write pipeline, AW and W, outstanding writes, B
   * - ``lc_home_rsp``
     - Response queues, reservations, rotation offers
   * - ``lc_home_fifo``
     - Small flop FIFO

``lc_home_pkg`` holds the internal types and must be compiled before the
modules.

Request queues
--------------

Local requests arrive on the rotation channel from ``lc_trk``. Each domain has
a read queue and a write queue of four entries. Write lines and masks are held
in one ``lc_ram_1r1w`` with four slots per domain, and the headers in flops.
``req_ready_o[d]`` is high when both of d's queues have room, because the
ready cannot depend on the kind of the item offered.

Remote requests arrive on ``rx_valid_i`` and are never refused. Each tracker
number has one entry, which holds the line offset, partition ID and
protection of its request. A ``WR`` writes its line and mask into a
``lc_ram_1r1w`` of 128 x 576 bits at its tracker number. A ``WMASK`` is kept
per domain until the ``WR`` of the same tracker arrives, and a ``WR`` without
it is a full line write. Each domain has a list of waiting reads and a list of
waiting writes, linked through one next-pointer array shared by all lists,
because a tracker number is on at most one list. The head of every list is
kept in registers.

Every write gets an arrival number of its domain (9 bits) when it arrives, a
remote one on delivery and a local one on transfer. A remote and a local write
of one domain in the same cycle are numbered remote first. Writes leave in
this order, so of the two write heads the older one goes first.

Home turn pipeline
------------------

Each cycle we register, for every domain, the request it would start next:
for reads the local or the remote head, alternating after each start when
both can go, and for writes the older head. A request is eligible only when
its response queue has a place for it, a read only when the line buffer entry
of its ID is free, and a write only when its domain has fewer than 16 writes
outstanding. In the cycle before turn cycle 0 (or 1) we copy the candidate of
the turn's owner into the start registers, so the start itself is driven
from flops.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Read (started in turn cycle 0)
     - Write (started in turn cycle 1)
   * - s-1
     - Owner's read prepared and announced to ``lc_label``
     - Owner's write prepared and announced to ``lc_label``
   * - s
     - AR, label check, queue pop, line buffer entry claimed
     - Label check, queue pop, line RAM read
   * - s+1, s+2
     - Waits for data
     - Line and mask copied from the RAM at the end of s+1, moved to the W
       register at the end of s+2
   * - s+3
     - Label result stored for the entry
     - Label result. AW and W beat 0 (turn cycle 0 of the next turn)
   * - s+4 to s+6
     -
     - W beats 1 to 3, ``WLAST`` on beat 3

In the preparation cycle the home drives ``label_ahead_valid_o`` and
``label_ahead_o`` with the check that the start would send. ``lc_label`` loads
its tag store address registers from it, so the 32 macros of the tag store are
driven from flops. The start itself can still fail (calendar held, an AR still
held, no room on the write path, a session reset), and then the announced
check costs only a tag read.

A request transferred in cycle n can start in cycle n+3 at the earliest. Turn
cycle 2 starts nothing, and turn cycle 3 is left to the configuration port of
``lc_label``. The AR address is ``MEM_BASE`` with the line offset in bits 27:6,
``arid`` is ``{remote, tracker}``, ``awid`` is the domain, and every burst is
four beats of 16 bytes, INCR. Because at most one write starts per turn, the
AW and W windows of two writes never overlap and the W register is free again
exactly when the next write needs it.

Reads
-----

Read data is written beat by beat into the read line buffer, four
``lc_ram_1r1w`` banks of 256 x 128 bits indexed by ARID, with a beat counter
per ID. R beats are registered once before use, so interleaved data needs no
order. On the last beat the response is SLVERR when the label check denied
the read or when any beat came back with a response other than OKAY, and OKAY
otherwise. The entry stays claimed until the response has left the home, and
the line is read out of the buffer only then.

Writes
------

Each domain keeps its started writes in a FIFO of 16 entries until their B
responses, which come back in issue order because the AXI ID is the domain.
The response is SLVERR when the label check denied the write or the memory
answered with an error.

Responses
---------

Each domain has four response queues: local reads (32), remote reads (32),
local writes (16) and remote writes (16). A place is reserved when the
operation starts and released when the response is taken, so a full queue
holds back only its own domain's starts. A finished operation is pushed one
cycle after its last R beat or its B. In the cycle before a domain's rotation
cycle we choose what the local and the remote channel offer and read the line
of at most one read from the buffer, which has one read port. Each channel
alternates between reads and writes, and when both want a read they alternate
too, the loser offering a write if it has one. A response refused by its
consumer is offered again in a later rotation cycle of the domain. For
example, a local read whose last beat arrives in cycle n is offered in the
first rotation cycle of its domain from n+3 on, unless an older response of
the same domain is chosen first.

The data of a read answered with SLVERR is zero. A remote read is answered with
an ``RD_RSP`` data packet and a remote write with a ``WR_RSP`` header packet,
both carrying the requester's tracker number and ``lc_rsp_body_t``.

Sessions
--------

On ``session_reset_i`` the home forgets the old session's remote work. Remote
lists, pending write masks and remote response queues are emptied, and remote
requests that had not started are dropped without reaching memory. Remote
reads and writes already issued are marked stale, finish in memory, and are
discarded when their data or B returns. A read of the new session on a tracker
number whose old read is still in memory waits until that read has returned,
because both use the same ARID and line buffer entry. While it waits, the
domain's later remote reads wait behind it, and local reads go ahead. No remote
response is offered in the cycle of ``session_reset_i``.

Initialization
--------------

The home starts nothing until ``init_done_i`` from ``lc_label`` is set, which
happens after the 8,192 cycles of its tag sweep. ``req_ready_o`` stays low
during the sweep. Remote requests that arrive during the sweep are stored and start after
it. ``m_axi_rready_o`` and ``m_axi_bready_o`` are high from the first cycle
after reset.

Memory that drops a ready
-------------------------

The memory must hold ``ARREADY``, ``AWREADY`` and ``WREADY`` high, and the
assertions report it when it does not. If it drops one anyway, the home holds
the AR, AW or W beat until it is taken and loses nothing. No read starts while
an AR is held, and no write starts while an earlier write still waits between
its start and its AW. Home turns of every domain are then delayed, so
isolation is lost, as the interface specification states.

Decisions
---------

The following points are not fixed by the interface specification and were
decided here.

* ``MEM_BASE`` is taken as 256 MiB aligned (its register holds only bits 47:28),
  so the memory address is formed by concatenation without an adder.
* Remote requests that have not started when a new session begins are dropped.
  Only operations already issued to memory are completed.
* A memory read beat with any response other than OKAY (EXOKAY included) makes
  the read SLVERR.
* Reads alternate between local and remote sources per domain. Writes follow
  arrival order only, with remote first when both arrive in one cycle.
* At most one read response leaves per cycle, because of the single read port
  of the line buffer. The other channel of the same domain may carry a write
  response in that cycle.
* The queue depths are four local reads and four local writes per domain, and
  32, 32, 16 and 16 responses per domain for the four response queues.
* Faults are reported by ``lc_label`` only. The home adds none.

Checks
------

The assertions at the end of each module cover the memory ready rules, at most
one read start and one write start per turn and only for the turn's owner, the
AW and its four consecutive W beats ``LabelLatency`` cycles after the write
start with ``WLAST`` on the fourth, no label check in turn cycle 3, the label
result exactly ``LabelLatency`` cycles after each check, every check announced
on ``label_ahead_o`` in the cycle before, one outstanding read
per ID and at most 16 writes per domain, remote entries written only when
free, a ``WMASK`` followed by the ``WR`` of its tracker, R data only for reads
in memory with ``RLAST`` on the fourth beat, B only for outstanding writes,
responses pushed only into reserved places and offered only in the domain's
rotation cycle, and never two read responses on the line buffer port in one
cycle.
