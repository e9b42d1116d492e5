lc_bridge interface specification
=================================

``lc_bridge`` joins two dies into one 256 MiB shared memory window. The same
design is placed on each die, and the two instances exchange 128-bit beats over
a PHY in each direction. Each die homes the part of the window that lives in its
own memory. A request from the local cluster is served by the local home when
its line is homed here, and is carried over the link to the peer's home when it
is not, so every access is checked once, at its home.

Traffic belongs to one of four domains. What a domain sees at the ports (every
handshake, every response and the cycle it arrives in) depends only on that
domain's own requests, its own memory responses and link errors. We get this
by giving every shared resource a calendar: each cycle or turn of it belongs to
one domain by a fixed function of the cycle count and the configured tables,
and a turn is never handed to another domain when its owner has nothing to do.

This document is the reference for verification. Everything needed to predict
the bridge's responses is here. Where two requests can meet on one address or
resource, the outcome is given, or the order is stated to be free.

Clock, reset and initialization
-------------------------------

Every port runs on ``clk_i`` (533 MHz). ``rst_ni`` is an active-low
asynchronous reset of the whole die. It may be asserted at any time, and it
must be released synchronously to ``clk_i``, because the bridge has no reset
synchronizer and every flop must leave reset in the same cycle. The two dies
have separate resets, and a reset of one die while the other keeps running is
the one reset that acts alone. Its effect on the surviving die is described
under `Sessions`_.

While ``rst_ni`` is low every valid and ready output is low. After reset the
bridge clears its page tag store with a sweep of 8,192 cycles (one 64-bit word
of eight tags per cycle). Until the sweep has finished, ``s_axi_awready_o``,
``s_axi_arready_o``, ``s_axi_wready_o``, ``coh_req_ready_o``, every
can-accept flag and ``apb_pready_o`` stay low, so an APB transfer started
during the sweep completes after it. ``STATUS.init_done`` reads 1 afterwards.
The link bring-up runs during the sweep.

The home serves the peer's memory requests with this die's tables
(``MEM_BASE``, partitions, label table and page tags), and after reset these
hold their reset values. The peer can already send requests then, for example
the write-backs it resends after a reset of this die. The home therefore
starts no request that arrived from the link until software sets
``HOME_CTRL.enable``, which resets to 0. Software sets it once it has written
``WINDOW_BASE``, ``MEM_BASE``, the region table, the partitions, the label
table and any page tags. The requests held this way are reads, writes,
coherent requests, write-backs, evicts and orphaned write-backs of every
domain. They wait in the home, in the order they would have started in, and
start once the bit is set. None is refused. Semaphore operations from the
peer are not held.

While the bit is 0 the peer sees its requests to this die wait in its
trackers without a response. No timeout applies to them beyond the link rules
of `Sessions`_. If software never sets the bit, these requests never complete,
and as the peer's trackers fill, its own can-accept flags fall in the domains
concerned. Holding needs no room beyond what the home already has, because
each request from the peer is stored in the home entry of its tracker number
and each orphaned write-back in a place of its own (see `Sessions and
resets`_), so the receiver still never pushes back. Clearing the bit again
holds the peer's requests that have not started yet, while those already
started finish.

While the bit is 0 the home holds the reads and writes of the local cluster
as well, plain and coherent, in its local queues and in arrival order. Local
write-backs and evicts are not held, because a line that a held peer request
has dirty cannot be dirty in the local cluster too. Once the bit is set, a
local read of a domain starts only after every peer write and write-back of
that domain that arrived while the bit was 0 has had its memory B response.
A held peer write is therefore never overtaken by a local access to its
line, whether the line is coherent or not. Local writes already keep their
arrival order with the peer's writes of their domain. The wait depends only
on the bit and on the domain's own requests, so it keeps isolation. A new
session ends it, because the home then drops the peer's plain writes that
have not started, and a peer write-back keeps its line blocked in the snoop
filter until it is written.

For example, die 1 holds line X modified and writes it back just before die 0
resets. In the new session die 1 sends the write-back again, and die 0's home
holds it. Die 0's cluster then reads X. The read waits in the home until
software on die 0 has set the bit and the write-back has been written to
memory, and it returns the written data.

The first write that sets ``HOME_CTRL.enable`` also sets
``HOME_CTRL.locked``, which only a reset of the die clears. From then on a
direct write of a shadowed table (see `Shadowed tables`_) is refused. Tables
then change only through their shadows and a switch, so every change that
takes a permission away meets the revoke check of the arm. Without the lock,
software could clear ``enable``, write an active label directly and set
``enable`` again, and the revocation would skip the recall. Clearing
``enable`` does not clear ``locked``.

Nothing in the bridge relies on initial values. All control state is reset.
RAM contents other than the tag store and the label table are undefined after
reset and are never read before they are written.

Ports
-----

All ports belong to ``clk_i``. Widths are the full-size configuration.

.. list-table:: Clock, reset, strap and interrupts
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock of every port
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``die_id_i``
     - in
     - 1
     - Die number. Die 0 leads the link bring-up. Must be stable while out of reset
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, ``IRQ_STATUS & IRQ_ENABLE`` not zero
   * - ``irq_domain_o``
     - out
     - 4
     - Per-domain interrupt lines for semaphore release notifications, bit d is ``SEM_PENDING[d]`` not zero and ``SEM_IRQ_ENABLE[d]`` set

The AXI4 slave (prefix ``s_axi_``) is the cluster's non-coherent port. It has
the AW, W, B, AR and R channels of AXI4 with a 48-bit address, 128-bit data,
8-bit IDs and a 4-bit partition ID on ``awuser`` and ``aruser``. ``awlock``,
``awcache``, ``arlock`` and ``arcache`` are accepted and ignored. There are no
QoS or region signals. Three per-domain flag vectors go with it.

.. list-table:: Per-domain flags
   :header-rows: 1

   * - Port
     - Width
     - Description
   * - ``s_axi_ar_can_accept_o``
     - 4
     - Bit d is 1 when an AR of domain d presented now will be accepted this cycle
   * - ``s_axi_aw_can_accept_o``
     - 4
     - Bit d is 1 when an AW of domain d of any length presented now will be accepted this cycle
   * - ``coh_req_can_accept_o``
     - 4
     - Bit d is 1 when a coherent request of domain d presented now will be accepted this cycle

Each flag of domain d depends only on domain d's own state. ``AxREADY`` equals
the flag of the domain of the presented request, and ``coh_req_ready_o``
likewise.

The coherent port (prefix ``coh_``) carries 64-byte line requests with a tag,
answers with the tag, snoops to the cluster and snoop answers. Its structs are
``lc_coh_req_t``, ``lc_coh_rsp_t``, ``lc_snp_t`` and ``lc_snp_rsp_t`` in
``lc_pkg``.

.. list-table:: Coherent port
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``coh_req_valid_i``, ``coh_req_ready_o``, ``coh_req_i``
     - in, out, in
     - Requests: read-shared, read-unique, clean-unique, write-back (with data) and evict, with tag, address and partition ID
   * - ``coh_rsp_valid_o``, ``coh_rsp_ready_i``, ``coh_rsp_o``
     - out, in, out
     - Responses: tag, response code, granted state and data
   * - ``coh_snp_valid_o``, ``coh_snp_ready_i``, ``coh_snp_o``
     - out, in, out
     - Snoops to the cluster: snoop-shared or snoop-invalidate, with an ID
   * - ``coh_snp_rsp_valid_i``, ``coh_snp_rsp_i``
     - in, in
     - Snoop answers, at most the snoop response bound (32 cycles) after the snoop is taken

The AXI4 master (prefix ``m_axi_``) goes to local memory. It has 8-bit IDs,
48-bit addresses and 128-bit data, and always issues four-beat INCR bursts of
16 bytes per beat.

.. list-table:: APB4 slave
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``apb_paddr_i``
     - in
     - 16
     - Byte address, word aligned
   * - ``apb_pwdata_i``, ``apb_pstrb_i``, ``apb_pprot_i``
     - in
     - 32, 4, 3
     - Write data, strobes (ignored, every write is a full word) and protection (ignored)
   * - ``apb_pid_i``
     - in
     - 4
     - Partition ID of the APB requester, used for the configuration label check
   * - ``apb_pready_o``, ``apb_prdata_o``, ``apb_pslverr_o``
     - out
     - 1, 32, 1
     - APB4 completion

.. list-table:: PHY parallel interface
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``phy_tx_data_o``
     - out
     - 128
     - One transmit beat every cycle, from a flop
   * - ``phy_rx_data_i``
     - in
     - 128
     - One receive beat every cycle
   * - ``phy_ready_i``
     - in
     - 1
     - PHY lanes are up
   * - ``phy_deskew_req_o``
     - out
     - 1
     - Asks the PHY to deskew its lanes, held until ``phy_deskew_done_i``
   * - ``phy_deskew_done_i``
     - in
     - 1
     - Deskew finished, held while the lanes stay deskewed

Rules for the cluster and the memory
------------------------------------

Valid signals cannot be withdrawn, so a channel stalled by its receiver would
carry one domain's stall into the next domain's turn. The bridge therefore
requires the following of the devices around it.

.. list-table::
   :header-rows: 1

   * - Rule
     - What is lost if it is broken
   * - The cluster holds ``s_axi_rready_i``, ``s_axi_bready_i``, ``coh_rsp_ready_i`` and ``coh_snp_ready_i`` high
     - Nothing is lost, duplicated or reordered, but responses and snoops of every domain are delayed and isolation is lost (see `Response backpressure`_ and `Snoop backpressure`_). Each stall writes a ``PORT`` fault log entry
   * - The cluster presents an AR, AW or coherent request only when the flag of its domain is set, and keeps per-domain request queues
     - A request presented without its flag waits on the channel and blocks every other domain behind it
   * - The cluster never uses one AXI ID for two domains at once
     - Responses keep the per-domain order described below, so the cluster may see one ID's responses out of order
   * - The memory holds ``m_axi_arready_i``, ``m_axi_awready_i`` and ``m_axi_wready_i`` high
     - The bridge holds the transfer. Later home turns of every domain are delayed, so isolation is lost. No data is lost
   * - The memory can hold 256 reads and 64 writes outstanding
     - The bridge never exceeds these, so nothing is lost as long as the memory accepts them

The testbench asserts each of these rules on the models it connects.

Address window, regions and partitions
--------------------------------------

An AXI address ``A`` is in the window when ``WINDOW_BASE <= A`` and
``A - WINDOW_BASE < 256 MiB``. ``WINDOW_BASE`` is 256 MiB aligned. The window
offset is ``A - WINDOW_BASE`` (28 bits), its line offset is bits 27:6 and its
page is bits 27:12. The same offset on the two dies names the same byte.

The region table has 16 entries. An entry matches a page when it is valid and
``base_page <= page <= limit_page``. The lowest-numbered matching entry
classifies the access. It gives the class (non-coherent, coherent or
semaphore), the set of domains allowed to use it and the die that homes it.
A coherent region should allow exactly one domain.

The partition table has 16 entries, indexed by the partition ID of a request.
A valid entry gives the request's domain and the label table index of the
requester's label. For flow control and ordering, a request whose partition
entry is invalid belongs to domain ``pid[1:0]``.

A burst is classified once, by its first address, because an AXI burst never
crosses a 4 KiB page.

.. list-table:: Classification of AXI requests, first match wins
   :header-rows: 1

   * - Case
     - Response
   * - Address outside the window, or in no region
     - DECERR
   * - Partition entry invalid
     - SLVERR
   * - Region class coherent or reserved (3)
     - SLVERR
   * - Domain not in the region's domain set
     - SLVERR
   * - Region class semaphore, and the burst is not one of the three operation shapes (see `Semaphores`_)
     - SLVERR
   * - Region class semaphore otherwise
     - One semaphore operation, at the semaphore's home die
   * - Otherwise
     - Served at the region's home die, subject to the label check

An error found here sends nothing to any home. Every line of the burst
completes with the error response and zero read data, in the same order and
response turns as lines that were served (see `AXI responses`_). Each such
burst writes a fault log entry (``REGION`` or ``DECODE``).

AXI slave operation
-------------------

Bursts and lines
~~~~~~~~~~~~~~~~

INCR bursts of up to 256 beats, WRAP bursts of 2, 4, 8 or 16 beats and FIXED
bursts of up to 16 beats are supported, with any ``AxSIZE`` up to 16 bytes and
any start address. Beat addresses follow the AXI4 rules. The bridge splits a
burst into line requests. Walking the beats in burst order, a line request
takes consecutive beats while they fall in the same 64-byte line, up to four
beats. For example a 16-byte INCR burst of 8 beats starting at offset 0x20
gives three line requests of 2, 4 and 2 beats, and a 4-byte INCR burst of 16
beats in one line gives four line requests of 4 beats.

A read line request reads the whole line at its home. Each beat returns the
16 bytes of the line at the beat's address rounded down to 16 bytes, on all
byte lanes. A write line request carries the bytes of its beats, selected by
``WSTRB``. Where beats of one line request write the same byte (FIXED bursts),
the later beat wins. A write line whose strobes cover all 64 bytes is a full
line write, and any other is a partial write.

Write data
~~~~~~~~~~

Each domain has a write staging area of 65 line entries, enough for the
largest burst (an 8-byte INCR burst of 256 beats that starts at offset 0x38
splits into 65 line requests). An AW of domain d is accepted only when nothing
is reserved in d's staging area, which is what ``s_axi_aw_can_accept_o[d]``
reports, and its acceptance reserves one entry per line request of the burst. A
reservation is released when the line leaves staging for a tracker. A domain
therefore stages at most one write burst at a time.

W beats follow AW order across all domains, as AXI requires.
``s_axi_wready_o`` is high exactly when an accepted AW still has beats to come,
from the cycle after the AW handshake, so beats always land in reserved space
and are never stalled. W beats that arrive before their AW is accepted wait
with ``s_axi_wready_o`` low until the cycle after it is, and a W beat is never
taken in the cycle in which its own AW is accepted. Note that this is a
departure from an always-high ``WREADY``, because AXI4 lets a master send
write data before its address and the bridge would not know the domain of such
data.

Trackers
~~~~~~~~

Every line request holds one tracker of its domain from allocation until its
response has left the port. Trackers are numbered 0 to 127 and grouped by eight.
The ``TRK_GROUPS`` register gives each group's owner (default 24, 48, 32 and 24
trackers for domains 0 to 3). A domain with no free tracker stops taking line
requests from its own staging area and read queue, which eventually lowers its
own can-accept flags and nobody else's.

Coherent requests take trackers of their domain too, except those that the
port answers itself (errors, and write-backs and evicts of lines homed here).
A read-shared, read-unique or clean-unique takes a tracker only while another
tracker of its domain stays free, so that a write-back or evict can always
get one. A domain with N trackers therefore holds at most N - 1 of these
requests, which is 23 for domains 0 and 3, 47 for domain 1 and 31 for domain
2 with the default ``TRK_GROUPS``. This bound does not depend on
``PeerSnoopLimit``, which limits the snoops that a home keeps outstanding at
the peer.

AXI responses
~~~~~~~~~~~~~

R beats, B responses and coherent responses leave the bridge only in
response turns (see `Calendars`_). In a response turn of domain d, which lasts
four cycles, the bridge sends at most one line request's R beats, one beat per
cycle from the first cycle of the turn, at most one B response, in the first
cycle, and at most one coherent response, in the first cycle. ``s_axi_rlast_o``
marks the last beat of a burst.

Within a domain, R data returns in AR acceptance order and B responses return
in AW acceptance order. This is stronger than AXI requires, and it means that a
slow remote read holds back a later local read of the same domain. Between
domains there is no order.

The response of a read line is OKAY, or SLVERR when its home denied it, or its
memory answered with an error, or a link-down timeout or a reset of the peer
die ended it (see `Sessions`_).
The B response of a burst is the worst response of its lines (DECERR over
SLVERR over OKAY). A write is answered only after the memory's B response at
its home.

Response backpressure
~~~~~~~~~~~~~~~~~~~~~

The response turns above assume that the cluster takes every response in the
cycle it is offered. AXI allows a master to hold ``RREADY`` or ``BREADY`` low,
and the bridge then keeps every response but can no longer keep the turns.

An R beat or B response that is not taken stays on its channel, unchanged,
until it is taken. The responses behind it wait inside the bridge, in a short
queue at the port or in their trackers. A response that cannot be handed to the
port in its response turn stays in its tracker and is handed over in a later
response turn of its domain. Nothing is dropped, duplicated or reordered. R
data still returns in AR acceptance order and B responses in AW acceptance
order within each domain, with the data and response codes they would have had
without the stall. A domain whose trackers all hold answered requests takes no
further line requests, which in time lowers its can-accept flags.

R and B are each one channel for all domains. A stall on either therefore
holds up the responses of every domain, and the isolation guarantee does not
hold while a stall lasts or while the responses it held up drain. During that
time R beats and B responses can leave in any cycle, in any domain's turn, and
several lines can leave in one turn. The delay that a stall adds is not
specified. Once the port has sent the responses it holds, every response again
starts in the first cycle of a response turn of its own domain, possibly a
later turn than it would have had without the stall. While the cluster holds
every ready high, none of this applies and the timing is exactly as described
above.

Coherent answers behave in the same way. An answer that is not taken stays on
``coh_rsp_o``, and later answers wait in their domain's coherent queue and
leave in the first cycle of a later response turn of their domain.

Every stall is logged, whether or not a response ends up late. A stall cycle
of a channel is a cycle in which its valid is high and its ready is low
(``s_axi_rvalid_o`` and ``s_axi_rready_i`` for R, ``s_axi_bvalid_o`` and
``s_axi_bready_i`` for B, ``coh_rsp_valid_o`` and ``coh_rsp_ready_i`` for
coherent answers, ``coh_snp_valid_o`` and ``coh_snp_ready_i`` for snoops,
see `Snoop backpressure`_). Each run of consecutive stall cycles on one channel writes
one fault log entry of kind ``PORT``, so a stall cycle that directly follows a
transfer on the same channel starts a new run. The entry describes the
response or snoop held in the first cycle of the run.

.. list-table:: ``PORT`` fault log entries
   :header-rows: 1

   * - Channel
     - ``FAULT_STATUS.domain``
     - ``FAULT_STATUS`` partition ID
     - ``FAULT_LINE``
   * - R
     - Domain of the AR
     - ``ARUSER`` of the AR
     - Bits 27:6 of the held beat's address
   * - B
     - Domain of the AW
     - ``AWUSER`` of the AW
     - Bits 27:6 of the address of the burst's last beat
   * - Coherent
     - Domain of the request
     - ``pid`` of the request
     - Bits 27:6 of the request address
   * - Snoop
     - ``coh_snp_o.domain``
     - 0
     - Bits 27:6 of ``coh_snp_o.addr``

The domain of a request is the one it is counted in for flow control, which is
``pid[1:0]`` when its partition entry is invalid. The entry reaches
``FAULT_STATUS``, ``FAULT_LINE`` and ``FAULT_COUNT`` at most four cycles after
the first stall cycle. For example, a cluster that holds ``RREADY`` low for ten
cycles while a read beat of domain 1 from partition 5 at address 0x1234_5670
waits logs one entry, which reads ``FAULT_STATUS`` = 0x00005161 (kind 6,
domain 1, partition ID 5) and ``FAULT_LINE`` = 0x8D159. A cluster that drops
``RREADY`` for one cycle in the middle of every line logs one entry per line.

Coherent port
~~~~~~~~~~~~~

The coherent port lets the cluster cache 64-byte lines of coherent regions
under MESI, with the peer die's cluster as the other participant. Every line
has a home, the die named by its region, and the home orders the coherent
transactions of the line (see ``coherence.rst``). The cluster sees its own
requests, their responses and the snoops of its copies. A coherent region
belongs to one domain, so everything in this section holds per domain and one
domain's coherent traffic never changes another domain's.

An AXI access to a coherent region gets SLVERR as listed above.

Requests
^^^^^^^^

.. list-table:: Coherent requests
   :header-rows: 1
   :widths: 8 18 18 56

   * - ``op``
     - Request
     - Cluster state
     - Purpose
   * - 0
     - read-shared
     - ``I``
     - A readable copy
   * - 1
     - read-unique
     - ``I``
     - An owned copy, to be written
   * - 2
     - clean-unique
     - ``S``
     - Ownership of a shared copy, without data where possible
   * - 3
     - write-back
     - ``M``
     - Gives up a dirty line. The line is in ``data``
   * - 4
     - evict
     - ``S`` or ``E``
     - Gives up a clean line
   * - 5 to 7
     - reserved
     - any
     - Answered SLVERR by the port

``coh_req_i.addr`` names the line (bits 5:0 are ignored), ``pid`` the
partition and ``tag`` the request. ``data`` is used by write-backs only. The
cluster must follow these rules, and the testbench asserts them:

* A domain has at most one request per line outstanding, from acceptance to
  its response. A write-back or evict is outstanding until its completion.
* A request is sent only from the cluster state in the table above. A dirty
  line is given up only with a write-back and a clean line only with an
  evict, never silently.
* A store to a line in ``E`` or ``M`` needs no request, and ``E`` becomes
  ``M`` silently.
* A tag is not reused in a domain while a request of that domain with the
  same tag is outstanding.
* A request is presented only when ``coh_req_can_accept_o`` of its domain is
  set.

The domain of a request is that of its partition entry, or ``pid[1:0]`` when
the entry is invalid. ``coh_req_ready_o`` is the flag of that domain.

.. list-table:: ``coh_req_can_accept_o[d]``
   :header-rows: 1
   :widths: 100

   * - High when all of these hold
   * - Initialization has finished
   * - Fewer than 4 of d's requests wait at the port, counted from acceptance
       until they are handed to a tracker of d or answered by the port
   * - No write-back of d waits at the port. A write-back waits from
       acceptance until it is handed to the home or, for a line homed on the
       peer, to a tracker
   * - One of d's 4 local write-back slots is free. A write-back of a line
       homed here takes a slot from its hand-over until the home's memory
       write has completed

The flag falls in the cycle after the acceptance that fills the queue or
takes the last slot. A request passed to a tracker keeps it until its
response is delivered, so a domain without free trackers stops draining its
queue and in time lowers its own flag.

Classification
^^^^^^^^^^^^^^

Each accepted request is classified once, like an AXI burst, and the first
matching case decides.

.. list-table:: Classification of coherent requests, first match wins
   :header-rows: 1
   :widths: 60 40

   * - Case
     - Response
   * - ``op`` reserved (5 to 7)
     - SLVERR
   * - Address outside the window, or in no region
     - DECERR
   * - Partition entry invalid
     - SLVERR
   * - Region class not coherent
     - SLVERR
   * - Domain not in the region's domain set
     - SLVERR
   * - Otherwise
     - Served at the region's home die, subject to the label check

An error found here sends nothing to any home and writes no fault log entry.
The port answers it with the request's tag, the error, state ``I``,
``has_data`` 0 and zero data (see `Coherent response timing`_).

Responses
^^^^^^^^^

``coh_rsp_o`` carries the request's ``tag``, ``resp``, the granted ``state``,
``has_data`` and the line in ``data`` (zero when ``has_data`` is 0). The
cluster takes the granted state when it takes the response.

.. list-table:: Granted states of an OKAY response
   :header-rows: 1
   :widths: 18 41 41

   * - Request
     - Line homed on this die
     - Line homed on the peer
   * - read-shared
     - ``S`` or ``E`` with data, or ``M`` with data when the peer's dirty
       copy was invalidated and the requester may write
     - ``S`` with data
   * - read-unique
     - ``E`` or ``M`` with data
     - ``E`` with data
   * - clean-unique
     - ``E`` or ``M`` with data
     - ``E``. Without data when the cluster's copy is still there, with
       data when a snoop-invalidate took it while the request was
       outstanding
   * - write-back, evict
     - ``I`` without data
     - ``I`` without data

``E`` and ``M`` are granted only to a requester that passes the write rule of
the label check at the home. A read-shared that passes only the read rule
gets ``S``. A read-shared that fails the read rule, and a read-unique or
clean-unique that fails either rule, is denied with SLVERR, state ``I`` and no
data. A denied response leaves in exactly the cycle that the allowed
response would have, and the home writes a fault log entry. The
response of a write-back or evict is always OKAY after classification. A
write-back that fails the write rule is dropped at its home, which logs a
``LABEL_WRITE`` fault.

A response with ``M`` hands the cluster dirty data, so the cluster must
later write the line back. A data response always holds the line's newest
value.

Write-backs and evicts
^^^^^^^^^^^^^^^^^^^^^^

A write-back or evict of a line homed here never leaves the die. The port
hands a write-back to the home within eight cycles of acceptance and answers
it at once (see below), and from then on any later request of the line, from
either die, sees its data. A reset of the die before the home has written
the line to memory loses the write-back with the rest of the die's dirty
data. Memory keeps the data it held at the reset, unless the surviving die
sends a write-back or orphaned write-back of the line again in the new
session (see `Sessions and resets`_), which is then written over it. That
data is never older than a write that the home has made, because the home
keeps the line closed from the moment it takes data from the peer until the
peer has dropped its copy (see `Data taken from the peer`_). An evict of a
line homed here ends at the port, because the home keeps no record of its own
cluster.

A write-back or evict of a line homed on the peer is sent over the link and
completes when the peer's home has written the line or taken the evict and
returned the request's tracker number. Its response then leaves like any
response that comes back from a home.

Once a write-back or evict has completed, the cluster may request the line
again.

Coherent response timing
^^^^^^^^^^^^^^^^^^^^^^^^

A coherent response leaves in the first cycle of a response turn of its
domain, and at most one leaves per turn. Responses reach the port from two
places, with these rules:

* The port answers classification errors, write-backs and evicts of lines
  homed here itself. An error or an evict is answered in the first response
  turn of its domain whose first cycle is at least four cycles after
  acceptance, a write-back at least eight cycles. These answers go out in
  acceptance order within the domain, one per turn, so an answer is pushed
  to a later turn by an earlier one. A turn that has a port answer gives it
  precedence.
* Every other response comes back from a home and leaves in the first cycle
  of a later response turn of its domain that has no port answer. The order
  of these responses within a domain is not specified and is not request
  order, so the cluster matches responses to requests by tag.

Because the port answers come first, their cycles depend only on the
domain's own coherent requests. A cluster that holds ``coh_rsp_ready_i`` low
gets the behavior of `Response backpressure`_.

For example, with the default tables domain 0 owns response turns 3, 8, 13
and 18. A domain 0 evict of a line homed here accepted in frame cycle 9 is
answered in frame cycle 32 (turn 8), because turn 3 starts in cycle 12, three
cycles after acceptance. A second one accepted in cycle 10 is answered in
cycle 52 (turn 13).

Snoops
^^^^^^

The bridge snoops the cluster for the home on either die. A snoop on
``coh_snp_o`` carries ``op`` (0 snoop-shared, 1 snoop-invalidate), the line
address in ``addr`` (``WINDOW_BASE`` plus the line offset, bits 5:0 zero),
the ``domain`` and an 8-bit ``id``. ``id`` bits 7:6 are the domain and bits
5:0 count the domain's snoops, so no two outstanding snoops share an ID. A
snoop of domain d is first offered in a cycle in which ``time.turn_cycle``
equals d and the calendar runs, and it is taken in the first cycle in which
``coh_snp_ready_i`` is high, which is the same cycle while the cluster holds
ready high. Each domain then gets at most one snoop every four cycles.
`Snoop backpressure`_ says what happens when ready is low. Snoops of one
domain from the local home and from the link leave in an order that is not
specified.

.. list-table:: Snoop answers
   :header-rows: 1
   :widths: 22 26 26 26

   * - Cluster state
     - snoop-shared
     - snoop-invalidate
     - ``hit``, ``dirty``
   * - ``I``
     - miss, stays ``I``
     - miss, stays ``I``
     - 0, 0
   * - ``S``
     - clean, stays ``S``
     - clean, to ``I``
     - 1, 0
   * - ``E``
     - clean, to ``S``
     - clean, to ``I``
     - 1, 0
   * - ``M``
     - dirty with the line, to ``S``
     - dirty with the line, to ``I``
     - 1, 1

A request outstanding for the line does not change the answer, which always
follows the cluster's current state. A line with a read-shared or
read-unique outstanding is in ``I`` and answers miss. A line with a
clean-unique outstanding answers from ``S`` and, after a snoop-invalidate,
keeps the clean-unique outstanding in ``I``. A line with a write-back or
evict outstanding has been given up and answers miss. ``dirty`` is ignored
when ``hit`` is 0.

The cluster answers on ``coh_snp_rsp_valid_i`` with the snoop's ``id``, in
one of the 32 cycles that follow the cycle the snoop was taken (the snoop
bound, ``Cfg.snoop_bound``). The port takes the answer at exactly the end of
the bound, 32 cycles after the take, whatever cycle it came in. A snoop with no
answer by then is taken as a miss, and an answer for an ID that is not
outstanding is ignored. Both break the protocol, can leave two dies with
conflicting copies of the line, and are flagged by an assertion.

Probes, which a home sends in place of the snoops of a denied request, never
reach the cluster. The port answers them itself.

Snoop backpressure
^^^^^^^^^^^^^^^^^^

The cluster should hold ``coh_snp_ready_i`` high. When it does not, the
snoop channel behaves like the response channels (see `Response
backpressure`_).

* A snoop that is not taken stays on ``coh_snp_o``, unchanged, with
  ``coh_snp_valid_o`` high, until the first cycle in which
  ``coh_snp_ready_i`` is high. The cluster applies it to its copy in that
  cycle, and the answer table above uses the cluster's state of that cycle.
* The channel carries one snoop at a time, so every later snoop of every
  domain, and every probe, waits in the port's queues. Once the held snoop
  is taken, each waiting snoop is offered in the next cycle in which
  ``time.turn_cycle`` equals its domain.
* Each run of stall cycles writes one ``PORT`` fault log entry, as listed in
  `Response backpressure`_.
* Isolation does not hold while a stall lasts or while the snoops it held up
  drain. The delay is not specified.

The snoop bound counts from the take, not from the first offer. The port
takes the answer 32 cycles after the take and passes it on after its usual
fixed delay, so the answer that is used is always the one the cluster gave
to the snoop it actually saw. Nothing in the home or the requester waits for a snoop answer
at a fixed cycle. Every transaction that needs the answer stays open until
it arrives, so a stall makes the transaction later and never changes its
outcome.

.. list-table:: A snoop taken late
   :header-rows: 1
   :widths: 24 76

   * - Snoop from
     - Outcome
   * - The local home
     - The home's transaction of the line stays open until the answer
       arrives, 32 cycles after the take plus the port's fixed 8 cycles.
       Its response, and any later request of the line from either die,
       waits for that. A write-back that the cluster presented before the
       take is held at the home by then, so a miss answer still takes the
       write-back's data
   * - The link
     - The answer is built 35 cycles after the take and goes to the peer's
       home on the link, behind every write-back and evict that the
       cluster presented before the take. The peer's home waits for it as
       for any answer from the link
   * - Either, denied request (probe)
     - The probe waits behind the held snoop and is answered by the port 32
       cycles after it starts, so the denied and the allowed request no
       longer answer in the same cycle during a stall

For example, a peer read-unique of line L, homed here, snoops the local
cluster, which holds L in ``M``. The snoop-invalidate of domain 0 is offered
in frame cycle 20, and the cluster holds ``coh_snp_ready_i`` low until cycle
29. The fault log records one ``PORT`` entry with domain 0, partition ID 0
and line L. The cluster takes the snoop in cycle 29, answers dirty with the
line (say in cycle 35), and goes to ``I``. The port takes the answer in cycle
61 and hands it to the home in cycle 69, nine cycles later than without the
stall. The home grants L to the peer with the dirty data, exactly as it would
have without the stall. Had the cluster written L back in cycle 25 instead,
it would answer miss in cycle 35, and the home would take the data of the
held write-back as the answer. A snoop of domain 1 that was due in frame
cycle 21 is offered in cycle 33, the first cycle of domain 1 after the take.

While the cluster holds ``coh_snp_ready_i`` high, every snoop is taken in
the cycle it is offered, and all of the timing above is exactly as without
this rule.

Snoops and responses of one line
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A snoop never overtakes the response of a copy that a home granted before
it. For a line homed on the peer, a snoop from the link is issued only after
every coherent response of its domain that arrived before it has left the
port. For a line homed here, the home keeps the line's transaction open
until the port has delivered its response, so its next snoop of the line
comes after the response. A snoop that does reach a line whose request is
still outstanding was ordered before that request at the home, and the
response that follows already accounts for the answer.

.. list-table:: Outcomes where coherent requests meet on one line
   :header-rows: 1
   :widths: 44 56

   * - Case
     - Outcome
   * - Both clusters read-shared the line
     - Both hold ``S``. A peer owner is downgraded to ``S`` by snoop-shared
   * - The clusters ask for ownership of the line at the same time
     - The home serves them one at a time. The first is granted, the
       second snoops the first owner away and is then granted
   * - A snoop-invalidate reaches a line with a clean-unique outstanding
     - The cluster answers clean and goes to ``I``. The response then has
       data (``E`` or ``M``)
   * - A snoop reaches a line with a write-back or evict outstanding
     - The cluster answers miss. The home takes the write-back's data or the
       evict as the snoop's answer, and the write-back or evict still
       completes
   * - A snoop reaches a line with a read outstanding
     - The cluster answers miss. The read is served after the snoop's
       transaction, and its data includes any dirty data that the snoop
       collected
   * - A coherent request and an AXI access to one line
     - The AXI access gets SLVERR at classification and never meets it
   * - Requests of two domains to one line
     - Only possible for a region that allows several domains, which
       software must not configure. Coherence is then not kept

Sessions and resets
^^^^^^^^^^^^^^^^^^^

Coherent traffic survives every link failure, because only a die reset
starts a new session (see `Sessions`_). Coherent requests, snoops, snoop
answers, grants, done packets, ``ANSWER_WRITTEN`` and ``ANSWER_TAKEN`` have no timeout. A
link-down timeout completes none of them, and when the link comes back the
session resumes and replay delivers each of them exactly once and in order.
Only a reset of either die ends them early.

When the peer die resets, the surviving die completes each of its domains'
read-shared, read-unique and clean-unique requests to the peer that has no
response yet with SLVERR, state ``I`` and no data, in the usual response
turns. It sends again every write-back and evict whose tracker number the
peer had not returned, and every snoop-shared answer with dirty data that
the old home had not confirmed written, as orphaned write-backs, together
with every other dirty snoop answer whose link slot the old home had not
acknowledged before the reset. The cluster's copies of lines homed on the
reset die may then be stale. Software cleans and invalidates them
(write-backs and evicts), makes no coherent read of those lines, and then
writes 1 to the domain's bit of ``COH_RECOVERY`` (see `Registers`_). The port
sends the recovery-done message once none of the domain's coherent requests
to the peer is outstanding, and the peer home leaves its recovery mode.
A home is in recovery mode in every domain from its own reset until the
domain's recovery done arrives, or until a session starts after a reset of
the peer die, whose cluster then holds no copies. In recovery mode every
local read-shared, read-unique, clean-unique and recall line start
snoop-invalidates the peer, whatever the filter shows.

Local requests for lines homed on the surviving die continue as usual through a
peer reset, and the home treats the peer's copies as gone. In the cycle the
new session starts, the home drops the reset peer's reads and upgrades,
writes the peer's write-backs it holds, and completes every transaction that
waits for a snoop or probe answer from the reset peer as if the peer had
answered miss. Its filter entries for the peer are then cleared, one filter
set in each of the domain's home turns from the new session. Until the last
set has been written, in the domain's 1,024th home turn, no coherent request,
write-back or evict of the domain from the peer starts at the home, whatever
its set, and each waits there. With the default ``HOME_CAL`` that is 256
frames (20,480 cycles) for domain 0 and 512 frames for domain 3.

The port holds the line of every dirty snoop answer until the link has
acknowledged the slot that carried it, and a snoop-shared answer also until
the home confirms it written. Only a home die reset uses these copies, as the
orphaned write-backs above. A link failure needs none of them, because
replay delivers the answer itself.

For example, the home snoops the peer for a read-unique, and the link fails
after the peer's dirty answer was sent but before its acknowledgement
returned. If the home had received the answer, the read-unique has completed
and the home die's receiver discards the copy that replay sends again as a
duplicate. Otherwise the replayed answer completes the read-unique. Either way
the home sees the answer once.

Data taken from the peer
~~~~~~~~~~~~~~~~~~~~~~~~

The surviving die sends data again only while it cannot know that the old
home has it. A home therefore keeps a line closed from the moment it takes
data of the line from the peer until it knows that the peer has dropped its
copy, so that no later write of the line can reach memory before a resend
that the peer might still make. The home takes peer data with a write-back,
with a dirty snoop answer, and with a snoop miss that finds the peer's
write-back held at the home. The peer drops its copy as follows.

.. list-table:: When the peer drops data that it could send again
   :header-rows: 1
   :widths: 34 66

   * - Data
     - Dropped when the peer receives
   * - Write-back
     - The ``COH_DONE`` that returns its tracker number
   * - Dirty answer to a snoop-shared, kept in an answer buffer
     - ``ANSWER_WRITTEN`` with the snoop's home transaction number
   * - Any other dirty answer
     - The acknowledgement of the link slot that carried it

The home keeps the transaction that took the data open until the link has
acknowledged the slot that carried its ``COH_DONE`` or ``ANSWER_WRITTEN``.
For any other dirty answer it waits instead for the acknowledgement of the
first new header or data slot of the domain that it builds after taking the
answer (a resent slot does not count). That slot carries the acknowledgement
of the answer's own slot, and the peer has dropped its copy once it has
received it. The slot is normally whatever the domain sends next, such as
the grant of the transaction. When such an answer waits and the home has
built no new header or data slot of the domain for 80 cycles, it queues one
``ANSWER_TAKEN`` packet for the domain, so that the domain's next slot is a
new header slot. A domain has
at most one ``ANSWER_TAKEN`` queued at a time, and while its stream keeps
its slots busy it sends none, so these confirmations take no link capacity.

While the transaction is open, every coherent request of the line from
either die, every peer write-back and evict of it, the home's own write-back
of it and a recall of it wait at the home, as they do behind any open
transaction of the line. A write-back of its own cluster that the home holds
also waits while a write-back of the same line from the peer is held, so a
snoop miss that passes the peer's data to the local cluster cannot let the
cluster's next write-back reach memory ahead of the peer's. The response of
the transaction is not delayed. Only what comes after it on the line is.

With the link up this adds about one round trip of the domain to the next
request of the line: the wait for a transmit slot of the domain, the trip to
the peer, the wait for a slot of the domain back and the trip home, as for a
request and its response. The figure is not specified. While the link
is down the line stays closed, because the peer may be unable to drop its
copy, and it opens when the session resumes and the acknowledgement arrives.
A reset of the peer die opens every such line at once, because the peer has
lost its copies. A reset of the home die loses the transaction, and the
peer's resend then carries the newest data of the line, since no later write
of it was made.

For example, die 0 homes line L, and die 1 holds L in ``M`` with version 1.
Die 1 writes L back, and die 0's home writes version 1 to memory and sends
``COH_DONE``. The link then goes down before die 1 has received it. Die 0's
cluster sends a read-unique of L, which waits at the home. If die 0 now
resets, the read-unique is lost with the die, die 1 sends the write-back
again in the new session, and memory holds version 1, the last write of L.
If the link comes back first, die 1 receives ``COH_DONE`` and drops its copy,
its acknowledgement reaches die 0, and the read-unique starts and is granted
with version 1.

The reset die's home holds the resent write-backs and evicts, the orphaned
write-backs and any new requests of the survivor until software on the reset
die sets ``HOME_CTRL.enable`` (see `Clock, reset and initialization`_). It
holds the reads and writes of its own cluster too, and its cluster's reads
then wait for the survivor's writes and write-backs that arrived before the
bit was set, so a read of a line whose write-back was resent returns the
written data. A port
sends at most 42 orphaned write-backs per domain after one home die reset,
one for each of the two kept snoop-shared answers, one for each of the 32
snoops that can be outstanding at it per domain (``PeerSnoopLimit``) and one
for each of the 8 slots of the domain's replay window, whose answers the home
may have received before the ack returned. The home has 42 places per domain
for them, each freed at the B of its memory write,
so an orphaned write-back always finds a place and no acknowledgement is sent
for it.

Calendars
---------

The frame is 80 cycles, counted by ``frame_cycle`` from 0 to 79. It holds 16
link slots of five cycles (slot ``s`` is cycles ``5s`` to ``5s+4``) and 20 turns
of four cycles (turn ``t`` is cycles ``4t`` to ``4t+3``). The epoch counter
counts frames. Die 1 takes its frame timing and epoch from die 0 at link
bring-up (see `Link bring-up`_).

.. list-table:: Calendars and their default tables
   :header-rows: 1

   * - Resource
     - Calendar
     - Default
   * - Transmit slot and replay RAM port
     - ``SCHEDULE``, owner of each of the 16 slots
     - Domain 0 slots 0, 4, 8, 12. Domain 1 odd slots. Domain 2 slots 2, 6, 10. Domain 3 slot 14
   * - Home pipeline, label check, memory AR, AW and W
     - ``HOME_CAL``, owner of each of the 20 turns
     - Turns 3, 8, 13, 18 domain 0. Turns 1, 2, 5, 6, 7, 11, 12, 15, 16, 17 domain 1. Turns 4, 9, 14, 19 domain 2. Turns 0, 10 domain 3
   * - AXI R and B, coherent responses
     - ``RSP_CAL``, owner of each of the 20 turns
     - Same as ``HOME_CAL``
   * - Internal channels between units
     - One cycle per domain in a four-cycle rotation (domain d in turn cycle d)
     - Fixed
   * - Configuration access to the tag store and label table
     - The last cycle of every turn, and every cycle in which die 1 holds its calendar
     - Fixed

The receive side has its own frame, the peer's transmit frame as it arrives.
A received slot belongs to the domain that owns its position in the schedule.

Label check
-----------

Each die checks every access to the memory it homes. The label table has 256
entries of 32 bits (confidentiality in bits 31:16, integrity in bits 15:0). The
tag store holds an 8-bit tag for each of the 65,536 pages of the window, and a
tag is an index into the label table. The requester's label is the label table
entry named by its partition entry, using the home die's own partition table.

With ``Cp``, ``Ip`` the page's label and ``Cr``, ``Ir`` the requester's label, and
``X <= Y`` meaning every bit set in X is set in Y:

* a read is allowed when ``Cp <= Cr`` and ``Ir <= Ip``,
* a write is allowed when ``Cr <= Cp`` and ``Ip <= Ir``,
* a request whose partition entry is invalid at the home is denied.

The home also denies a read or write that its own region and partition
tables refuse, in the same way (see `Tables that disagree`_).

A denied read is still issued to memory. Its data is replaced by zeros and its
response is SLVERR. A denied write is issued with every strobe low and
answered with SLVERR. A denied access therefore changes no state and answers in
exactly the cycle the same access would if allowed. Each denial writes a fault
log entry at the home die.

The home's own memory writes are not checked. These are the dirty snoop
answers it writes, whatever snoop brought them (a read of either die, a
filter eviction or way drain, a page tag or region recall), and the orphaned
write-backs after a reset of the home die. They carry no requester's
partition, so they are never denied and log no fault, whatever partition
entry 0 holds.

After reset every tag is 0 and every label table entry is 0, so every access is
allowed until software programs them. A tag write takes effect for checks that
start after the APB write completes, unless it recalls coherent pages (see
`Page tag recall`_). A direct write of the label table likewise, and a switch
from frame cycle 0 of its epoch (see `Reconfiguration at epochs`_).

Page tag recall
---------------

A line of a coherent page can be held by either cluster under the page's
current tag. If the tag changed under it, a later write-back of a dirty line
could fail the write rule of the new label and be dropped. A tag write that
changes a coherent page is therefore a recall: the home takes every copy of
the page's lines back before the new tag applies.

A ``TAG_CMD`` write (value 1) recalls when its tag word (pages 8w to 8w+7)
overlaps a region that is valid, coherent and homed on this die in the active
region table. We call such a word a coherent word. A tag write to any other
word behaves as before. For a coherent word the APB transfer completes within
the usual 16 cycles, the tag store keeps the old word, and ``RECALL_STATUS.tag``
reads 1 from the cycle after the transfer completes. The home then decides,
page by page, which pages to recall. A page is recalled when its new tag
differs from its old tag and the first valid region that contains it (lowest
index) is coherent and homed on this die. The page's domain is the lowest set
bit of that region's domain set, and the recall runs in that domain's home
turns only.

Each recalled page is recalled line by line, from line 0 to line 63 of the
page, and the pages in ascending order. The home offers one line start in
turn cycle 2 (the non-memory cycle) of each home turn of the page's domain,
beginning with the first such cycle that falls 11 or more cycles after the
APB transfer completed. A line start snoop-invalidates the local cluster and,
when the snoop filter shows the peer holding the line (``S`` or ``U``), the
peer. In recovery mode it snoops the peer for every line. Dirty answers are
written to memory in the domain's write cycles without a label check, as for
any snoop answer. A line start is refused, and offered again in the domain's
next home turn, when the line has an open transaction or a held write-back or
evict, when the domain's home transaction table has no free entry, or when
the domain has its limit of local or peer snoops outstanding. When a peer
evict of the domain waits for the same cycle, the evict and the recall take
the cycle in turn.

Once every page's last line has started and every transaction of the recall
has closed, the new word is written into the tag store in a configuration
cycle (turn cycle 3, or any cycle while the calendar is held), as the table
below gives.
Checks that start after that cycle use the new tags, and ``RECALL_STATUS.tag``
reads 0 from the cycle after the write. All eight pages of a coherent word
take their new tags at this point, including pages that were not recalled.
When no page of the word needs a recall, the word is written in the first
configuration cycle that falls 11 or more cycles after the transfer
completed.

From the cycle after the APB transfer completes until the cycle after the new
word is written, no coherent read-shared, read-unique or clean-unique of a
page of the word starts at the home, whether it comes from the local cluster
or from the peer. Such requests wait in their queues, and their label check
uses the new tag. Write-backs and evicts are never held. Because a line start
waits for every write-back or evict held for its line, and the tag store
keeps the old word until the end, every write-back of a copy granted under
the old tag is checked against the old tag.

.. list-table:: Recall timing
   :header-rows: 1

   * - Quantity
     - Value
   * - First line start offered
     - Turn cycle 2 of the domain's first home turn whose turn cycle 2 is 11 or more cycles after the transfer completed
   * - Last line start, n pages recalled
     - In the domain's (64n + r)-th home turn counted from the first offer, where r is the number of offers refused or given to a peer evict (r is 0 when the domain has no other coherent traffic)
   * - New word written
     - In the first configuration cycle that is at least 3 cycles after the last transaction of the recall has closed and at least 7 cycles after the last line start
   * - ``RECALL_STATUS.tag`` and the holds end
     - The cycle after the new word is written

A transaction of the recall closes when its local snoop has been answered (at
the snoop bound, 32 cycles after the cluster takes the snoop), its peer snoop has been answered and any
dirty data has been written (memory's B). The peer snoop answer waits for the
link, so a recall whose peer holds a line lasts as long as the link takes.
For an idle page in a domain with k home turns per frame, the line starts
take 64/k frames. With the default calendar that is 16 frames (1,280 cycles)
for domain 0, 6.4 frames for domain 1, 16 frames for domain 2 and 32 frames
(2,560 cycles) for domain 3.

While ``RECALL_STATUS.tag`` reads 1, a ``TAG_CMD`` write of any word returns
PSLVERR, changes nothing and logs a ``CFG_WRITE`` fault (``FAULT_LINE`` bits
15:0 are 0x20C). A ``TAG_CMD`` write of a coherent word is refused in the same
way while a region recall runs or holds (see `Recall before a table switch`_)
and while ``SWITCH_STATUS.armed`` or ``busy`` is set, so that the recall sees
one region table and one calendar throughout. A ``TAG_CMD`` read (value 2)
during a recall is allowed and returns the old word. ``TAG_INDEX`` and
``TAG_DATA`` can be written at any time.

For example, with the default calendar and a coherent region of domain 0
homed on die 0 that covers pages 0x0100 to 0x01FF, software on die 0 writes
0x20 into ``TAG_INDEX`` (pages 0x100 to 0x107), the old word with byte 1
changed to 200 into ``TAG_DATA_LO`` and ``TAG_DATA_HI``, and 1 into
``TAG_CMD``. Page 0x101 is recalled in domain 0's turns 3, 8, 13 and 18,
lines 0x4040 to 0x407F one per turn. Coherent reads of pages 0x100 to 0x107
wait, and software polls ``RECALL_STATUS`` until ``tag`` reads 0 before it
writes the next tag word.

Memory port
-----------

Each home turn (four cycles) of a domain can issue one read and one write of
that domain to memory.

* A read is one AR of four 16-byte beats (``arlen`` 3, ``arsize`` 4, INCR) at
  ``MEM_BASE + offset``, line aligned, with ``arid`` = {remote, tracker number}
  (bit 7 is 1 for a request from the peer). Read data of different IDs may be
  interleaved.
* A write is one AW with ``awid`` = domain, and its four W beats, issued in four
  consecutive cycles starting with the AW.
* A read's AR leaves in the first cycle of a home turn of its domain. A write
  starts in the second cycle of the turn, and its AW leaves three cycles later
  (the label check latency), in the first cycle of the next turn, so the
  memory's write calendar is the home calendar delayed by one turn.
* ``m_axi_rready_o`` and ``m_axi_bready_o`` are high from the first rising
  edge of ``clk_i`` after ``rst_ni`` is released. In the cycle of the release
  they are still low.
* At most 256 reads (one per ID) and 64 writes (16 per domain) are outstanding.
* Every valid output falls while ``rst_ni`` is low, so a reset during a
  write's four W beats cuts the burst short. What memory then holds of that
  line depends on the memory. The testbench memory writes a line only when
  its last beat arrives, so there the line keeps its earlier data.

A write reaches the home when the home's queue takes it. A local write
reaches it when the home's local queue accepts it from ``lc_trk``, and a peer
write when the receiver delivers it. Writes of one domain, local and remote,
reach memory in that arrival order, under one AXI ID, so the memory keeps it.
The home answers a write only after its B response, so any access that starts
after the answer sees it.

How long a local write waits in ``lc_trk`` depends on the domain's other
writes, and neither arrival shows at the AXI ports. Seen from the ports, two
dies' writes to one line that are in flight together may therefore be
performed in either order, and each is performed whole. A write whose AW is
accepted after the other write's B response is ordered after it, and a peer
write delivered before a local write's AW is accepted is ordered before it,
because a local write reaches the home only after its AW. For example, when
die 0 writes a line of domain 2 and die 1 writes the same line 20 cycles
later, before die 0's B, memory may end with either die's data in the bytes
that both wrote, and a read from either die that starts after both B
responses returns the write ordered last. One die's own writes of a domain
reach the home in AW order. A read and a write to the same line
that are in flight at the same time, in the same or different domains, may be
ordered either way.

Semaphores
----------

The bridge holds 64 hardware semaphores. Semaphore ``n`` (0 to 63) is homed at
die ``n[5]``, so each die holds the state of 32 of them in flops and decides
every operation on them. Software reaches a semaphore with a single-beat AXI
access to a region of class semaphore. The request holds a tracker like a read
or a write, goes to the local semaphore unit when the semaphore is homed here or
over the link to the peer when it is not, and completes through the usual R or
B response in the domain's own response turns and in its domain's order.

Each semaphore is either free or held by an owner, which is the pair (die,
partition ID) of the request that acquired it. It also has a 32-bit label,
written through ``SEM_LABEL``, and a set of subscribers. A subscriber is a
(die, domain) pair and records the partition ID of its last subscribe
operation, whose label stands for the subscriber's label.

Operations
~~~~~~~~~~

The semaphore number is bits 5:0 of the line offset (address bits 11:6 of the
window offset), so every 4 KiB page of a semaphore region holds all 64
semaphores, and the pages of a region alias. The region's home die bit is not
used. The operation follows from the direction and the 16-byte lane of the
beat (window offset bits 5:4).

.. list-table:: Semaphore operations
   :header-rows: 1

   * - Burst
     - Operation
     - Response
   * - Read, lane 0
     - Try-acquire. Granted when the semaphore is free, and the requester becomes its owner
     - OKAY, R data bit 0 is 1 when granted and 0 when busy, every other bit zero
   * - Write, lane 0
     - Release by the owner. The semaphore becomes free and its subscribers are notified. The write data is ignored
     - OKAY on B
   * - Write, lane 1
     - Subscribe when bit 0 of byte 16 of the line is 1, unsubscribe when it is 0. A byte not selected by ``WSTRB`` counts as zero
     - OKAY on B

A burst in a semaphore region must have ``AxLEN`` 0. Any ``AxSIZE`` and burst
type is accepted, and only the lane of the address matters, so a 4-byte read
at window offset 0x1FC0 of the region is a try-acquire of semaphore 63. The
result is in byte 0 of the line (``RDATA`` bit 0), so a narrow read should
include that byte, and a subscribe should write byte 16. A burst with
``AxLEN`` above 0, a read in lanes 1 to 3 and a write in lanes 2 or 3 are
classification errors. They get SLVERR on every line, with zero read data, and
write a ``REGION`` fault log entry like the other rows of the classification
table. A multi-line burst is therefore never a semaphore operation.

A try-acquire by the current owner returns busy, because semaphores are not
recursive. A busy answer is not an error. Subscribing replaces the recorded
partition ID of the requester's (die, domain), and unsubscribing removes the
(die, domain) whatever partition subscribed it. Neither is an error when
nothing changes.

Label rules
~~~~~~~~~~~

The requester's label is the label table entry named by its partition entry in
the partition table of the semaphore's home die. Try-acquire and release both
read and write the semaphore, so both rules of `Label check`_ must hold against
the semaphore's label (``Cs``, ``Is``):

* read: ``Cs <= Cr`` and ``Ir <= Is``,
* write: ``Cr <= Cs`` and ``Is <= Ir``.

Together they allow the operation exactly when the two labels are equal. After
reset every semaphore label and every label table entry is zero, so every
operation passes these rules and every subscriber may be notified until
software programs them. A release notification goes to a subscriber only when
the semaphore's label may flow to the subscriber's label (``Cs <= Cn`` and
``In <= Is``, with ``Cn``, ``In`` the label table entry of the recorded
partition at the home die, taken when the release is decided). Subscribe and
unsubscribe are not checked against labels, because the flow is checked at
every release.

The home die keeps a copy of the label of each of its 16 partition entries. A
``PARTITION`` write reads the label table entry at the new index and writes
the partition entry and its copy together in the cycle the APB transfer
completes, and a ``LABEL`` write updates the copy of every partition that
names that entry in the cycle it completes. A switch replaces every copy with
the label that the new partition entry names in the new label table, from
frame cycle 0 of its epoch. The label check of memory accesses does not use
the copy.

Errors and faults
~~~~~~~~~~~~~~~~~

The home decides each operation in this order, and the first failing rule
gives the answer. A failed operation changes no state, answers SLVERR (zero R
data for a try-acquire) and writes a fault log entry of kind ``SEMAPHORE`` (7)
at the home die.

.. list-table:: Semaphore errors
   :header-rows: 1

   * - Case
     - Operations
     - Reason code
   * - Partition entry of the requester invalid at the home die
     - All four
     - 3
   * - Labels not equal
     - Try-acquire, release
     - 1
   * - Semaphore free, or held by another (die, partition ID)
     - Release
     - 2

The fault log entry carries the requester's domain (the domain of its request
on its own die) and partition ID in ``FAULT_STATUS``, and in ``FAULT_LINE`` the
semaphore number in bits 5:0, the operation in bits 9:8 (0 try-acquire, 1
release, 2 subscribe, 3 unsubscribe), the requester's die in bit 12 and the
reason code in bits 17:16. For example a release of semaphore 40 by partition 6
of domain 2 on die 0, while partition 5 holds it, logs at die 1
``FAULT_STATUS`` = 0x00006271 and ``FAULT_LINE`` = 0x00020128. The home can
take two operations in one cycle and logs them as two faults of that cycle, the
one from the link first.

The requester of an operation that goes to the peer sees only the SLVERR. The
entry is in the home die's log.

Semaphore unit and ordering
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The semaphore unit of the home die takes every operation in the cycle it
arrives, at most one from its own die's trackers and one from the link per
cycle, and decides it exactly three cycles later (cycle ``a + 3`` for an arrival
in cycle ``a``), whatever the state of the semaphore and whatever else arrives.
No operation waits for another. Operations of different cycles take effect in
arrival order. The unit uses neither home turns nor the label check pipeline
of memory accesses.

When two operations arrive in the same cycle, the one from the link is applied
first and the local one sees its result. For example, two try-acquires of one
free semaphore in the same cycle grant it to the requester on the other die and
answer busy to the local one. A release from the link and a local subscribe of
the same semaphore in one cycle notify the subscribers without the new one,
and in the opposite roles the new subscriber is notified.

The label of the semaphore and of the requester are read in cycle ``a + 1``,
so an operation that arrives in or after the cycle in which a ``SEM_LABEL``,
``PARTITION`` or ``LABEL`` write completes uses the new value. The subscriber
labels of a release are read in cycle ``a + 3``.

Notifications and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A successful release decided in cycle ``a + 3`` notifies every subscriber whose
label check passes. For a subscriber on the home die, bit ``n`` of its domain's
``SEM_PENDING`` is set from cycle ``a + 4``. For a subscriber on the peer, the
home marks semaphore ``n`` as waiting to be sent to that domain and sends a
``SEM_NOTIFY`` packet in the domain's own slots. One packet carries every
semaphore of the home die then waiting for that domain, and the receiver sets
the bits of its ``SEM_PENDING`` in the cycle of delivery. The waiting marks
are bits, not a queue, so a notification is never lost while the transmit
queue is full, and two releases of one semaphore before the packet leaves give
one bit. For an otherwise idle subscriber domain e the packet is pushed
into e's transmit queue at the home in the first cycle at or after ``a + 5``
whose turn cycle is e, and from there it travels like a ``SEM_RSP`` (see
`Port latency`_).

``SEM_PENDING[d]`` holds one bit per semaphore (``_LO`` semaphores 0 to 31,
``_HI`` 32 to 63), set by notifications and cleared by writing 1. A clear
acts at the end of the APB write's completion cycle (``apb_pready_o`` high),
so the bit reads 0 from the next cycle. A received ``SEM_NOTIFY`` sets its
bits from the cycle after delivery. A set and a clear of one bit in the same
cycle leave it set, where a set counts in the cycle in which its release is
decided or its ``SEM_NOTIFY`` delivered, and a clear in its completion cycle.
``irq_domain_o[d]`` is high in
every cycle in which a bit of ``SEM_PENDING[d]`` reads 1 and bit d of
``SEM_IRQ_ENABLE`` is 1. ``SEM_IRQ_ENABLE`` resets to 0xF, so the line follows
the pending bits until software masks it.

Notifications are traffic of the subscriber's domain. They use its transmit
slots and queue entries and can therefore delay its other requests to the
peer. A domain takes this only by subscribing, and only releases whose label
may flow to it reach it.

Link traffic
~~~~~~~~~~~~

An operation homed at the peer is sent as a ``SEM_OP`` header packet on the
domain's transmit queue, with the requester's tracker number. The home answers
with ``SEM_RSP`` in the same domain's slots, and the tracker completes the
request through its R or B response. ``SEM_OP``, ``SEM_RSP`` and
``SEM_NOTIFY`` are ordinary header packets of the domain's stream. They get
sequence numbers, are kept for replay and are delivered exactly once and in
order (see `Sequence numbers, acknowledgements and replay`_), so an operation
is never applied twice.

The home's answers and notifications enter the transmit queue through their
own producer. In a rotation cycle of domain d, the packets of lc_home's
responses go first, and a waiting ``SEM_RSP`` or ``SEM_NOTIFY`` of d is pushed
when the home has no response of d in that cycle and the queue has room.
``SEM_RSP`` goes before ``SEM_NOTIFY``, the lowest tracker number first.

Port latency
~~~~~~~~~~~~

The latency of an operation at the port depends only on the cycle its request
arrives in and on its own domain's traffic, never on other domains or on the
state of the semaphore. For an otherwise idle domain d (no other traffic of d
on either die) and a cluster that holds every ready high, with ``T`` the cycle the AR or AW is accepted and ``W`` the
cycle the W beat is accepted, let ``c`` be the first cycle at or after
``T + 3`` (a read) or ``W + 3`` (a write) whose turn cycle is d. lc_trk takes
the line request in cycle ``c``.

* Homed at the requester's die. The operation reaches the semaphore unit in
  ``c + 4``. The R beat of a try-acquire is in the first cycle of the first
  response turn of d that starts at or after ``c + 11``. The B of a release or
  subscribe is in the first cycle of the first response turn of d that starts
  at or after ``c + 15``.

* Homed at the peer. ``SEM_OP`` is pushed into d's transmit queue in ``c + 4``
  and leaves in the first slot ``s`` owned by d whose decision cycle (frame
  cycle ``5s - 8`` modulo 80) is at or after ``c + 5``. It is delivered at the
  home in cycle ``h``, the receive position ``(s + 1, 1)``, which is
  ``D + 6`` cycles after beat 0 of slot ``s`` left ``phy_tx_data_o``, for a
  PHY delay of ``D`` cycles (16 in the testbench). The home decides it in
  ``h + 3``, and pushes ``SEM_RSP`` in the first cycle at or after ``h + 5``
  whose turn cycle (in the home's frame) is d. It leaves in the first slot
  ``s'`` of the home owned by d whose decision cycle is at or after the push
  plus one, and is delivered back in cycle ``r``, ``D + 6`` cycles after beat 0
  of ``s'`` left the home. The R beat is in the first cycle of the first
  response turn of d that starts at or after ``r + 4``. For a write, let ``q``
  be the first cycle at or after ``r + 2`` whose turn cycle is d, and the B is
  in the first cycle of the first response turn of d that starts at or after
  ``q + 3``.

Turn cycles, slots and response turns are counted in the frame of the die
they happen on. Die 1's frame lags die 0's by ``D`` cycles (see
`Link bring-up`_).

As an example take the default tables, domain 0 on die 0, and a try-acquire of
semaphore 3 (homed at die 0) whose AR is accepted in frame cycle 9. ``c`` is
frame cycle 12, the operation reaches the unit in cycle 16 and is decided in
cycle 19, and the R beat leaves in the first cycle of turn 8 (frame cycle 32),
23 cycles after the AR.

Resets and sessions
~~~~~~~~~~~~~~~~~~~

A die reset clears every semaphore homed there (free, no subscribers, labels
zero), its ``SEM_PENDING`` registers and every answer or notification it had
not yet sent. The peer sees a new session with the peer's fresh bit set, and
in the cycle that session starts it

* releases every semaphore it homes that the reset die held,
* removes every subscription of the reset die,
* drops operations from the link that are still inside its semaphore unit,
  and every ``SEM_RSP`` and ``SEM_NOTIFY`` not yet sent,
* and notifies its own subscribers of each semaphore so released, under the
  usual label check, within 40 cycles.

A local operation that reaches the semaphore unit two cycles before that
cycle or later sees the semaphores already released. The surviving die's ownership of semaphores homed at the reset die
is lost with them. Software learns of it from the peer-reset interrupt, and a
release it sends afterwards gets SLVERR with reason 2.

A link failure, with or without a link-down timeout, ends no session and
loses nothing. Semaphore operations to the peer have no timeout. They wait in
their trackers, and the answers and notifications of both homes wait in their
transmit queues, until the link comes back and replay delivers them. A
try-acquire and a release outstanding across an outage therefore each
complete once, with the result the home decided.

Link format
-----------

A slot is five beats, 640 bits, beat 0 first on the wire. Beat 0 bits 127:84
are the slot control field and bits 83:0 hold one packet.

.. list-table:: Slot control field (beat 0)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 127:96
     - ``crc``
     - CRC-32 of the slot, computed with this field zero
   * - 95:94
     - ``kind``
     - 0 null, 1 header, 2 data, 3 training
   * - 93:90
     - ``seq``
     - Sequence number of a header or data slot in its domain, 0 otherwise
   * - 89:86
     - ``ack_seq``
     - Last sequence number delivered in order from the peer, same domain
   * - 85
     - ``ctl_n``
     - Inverted bit of the control word (see `Agreement with the peer`_)
   * - 84
     - ``nak``
     - Asks the peer to resend from ``ack_seq + 1``

The CRC uses the polynomial 0x04C11DB7, most significant bit first, without
reflection or final inversion. It runs over beat 0 (with ``crc`` zero) from bit
127 down to bit 0, then beats 1 to 4 in the same way. Its initial value is
``0xFFFFFFFF`` XOR ``{owner, slot}`` placed in bits 5:0, where ``slot`` is the
slot index in the sender's frame and ``owner`` is that slot's owner in the
sender's active schedule. Training slots use owner 0. Two dies with different
schedules therefore fail every non-training slot, and the training exchange
reports the mismatch.

A null slot carries only the control field. A header slot carries up to five
header packets, packet i in bits 83:0 of beat i, packed from beat 0, with the
remaining packets and bits zero. A data slot carries one data packet in beat 0
and the line in beats 1 to 4 (bytes 0 to 15 in beat 1, byte k of a beat in bits
8k+7:8k).

Packets are 84 bits: opcode in bits 83:79, tracker number in bits 78:72 and a
72-bit body. Most packets use only the upper 30 bits of their body, and their
short form is the upper half of the packet, 42 bits: opcode in bits 41:37,
tracker number in bits 36:30 and body bits 71:42 in bits 29:0. The full packet
is the short form followed by 42 zero bits. A packet has a short form when the
table below says so and its body bits 41:0 are zero, which every sender keeps.
``WMASK`` and ``SEM_NOTIFY`` have none.

Beat 0 of a data slot holds its data packet in short form in bits 83:42 and a
riding packet in bits 41:0. The riding packet is the short form of the header
packet that follows the data packet in the domain's stream, or zero (opcode
``NONE``) when the next packet is a data packet, has no short form, or was not
queued in time. For example, a home that sends a grant with data and then the
snoop-invalidate of a victim puts both into one data slot: ``COH_RSP_DAT`` in
bits 83:42 and ``SNP_INV`` in bits 41:0, so a stream of such pairs needs one
slot per line. The riding packet belongs to the slot like any other packet: it
has the slot's sequence number, is covered by its CRC, is resent with it and
is delivered right after the data packet, exactly once. A data slot without a
riding packet looks the same as before riding packets existed, because the
data packet's lower 42 bits are zero.

.. list-table:: Packets
   :header-rows: 1

   * - Opcode
     - Name
     - Kind
     - Body (from bit 71 down)
     - Short form
   * - 0
     - ``NONE``
     - --
     - Unused packet position
     - yes
   * - 1
     - ``RD``
     - header
     - line offset (22), partition ID (4), prot (3), zero
     - yes
   * - 2
     - ``WR``
     - data
     - line offset (22), partition ID (4), prot (3), zero
     - yes
   * - 3
     - ``WMASK``
     - header
     - byte mask (64), zero. Sent just before the ``WR`` of a partial write, same tracker
     - no
   * - 4
     - ``RD_RSP``
     - data
     - response (2), zero. Zero data when the response is not OKAY
     - yes
   * - 5
     - ``WR_RSP``
     - header
     - response (2), zero
     - yes
   * - 8, 9, 10
     - ``RD_SHARED``, ``RD_UNIQUE``, ``CLEAN_UNIQ``
     - header
     - As ``RD``. Coherent requests to the home
     - yes
   * - 11
     - ``WRITE_BACK``
     - data
     - As ``WR``. The line is written whole
     - yes
   * - 12
     - ``EVICT``
     - header
     - As ``RD``
     - yes
   * - 13, 14
     - ``SNP_SHARED``, ``SNP_INV``
     - header
     - line offset (22), zero. The tracker field holds the home transaction number
     - yes
   * - 15
     - ``SNP_RSP``
     - header
     - answer (2: 0 miss, 1 clean), zero. Tracker field as the snoop's
     - yes
   * - 16
     - ``SNP_RSP_DAT``
     - data
     - answer (2: 2 dirty), zero, and the dirty line. Tracker field as the snoop's
     - yes
   * - 17
     - ``COH_RSP``
     - header
     - response (2), grant (2: 0 none, 1 ``S``, 2 ``E``, 3 unique without data), two returned tracker numbers (a valid bit and 7 bits each), zero
     - yes
   * - 18
     - ``COH_RSP_DAT``
     - data
     - As ``COH_RSP``, with the line. Zero data when the response is not OKAY
     - yes
   * - 19
     - ``PROBE``
     - header
     - zero. Tracker field holds the home transaction number
     - yes
   * - 20
     - ``PROBE_RSP``
     - header
     - zero. Tracker field as the probe's
     - yes
   * - 21
     - ``COH_DONE``
     - header
     - As ``COH_RSP`` with response OKAY and grant none. Carries returned tracker numbers only
     - yes
   * - 22
     - ``ORPHAN_WB``
     - data
     - line offset (22), zero, and the line. Tracker field holds the answer buffer number (0 to ``AnswerBuffers`` - 1) of a kept snoop-shared answer, or a number from ``AnswerBuffers`` up (at most ``AnswerBuffers`` + ``PeerSnoopLimit`` + 7) for another dirty answer that the link had not acknowledged before the reset
     - yes
   * - 23
     - ``ANSWER_WRITTEN``
     - header
     - zero. Tracker field holds the home transaction number of a snoop-shared whose dirty answer memory has taken
     - yes
   * - 27
     - ``ANSWER_TAKEN``
     - header
     - zero. Tracker field zero. The home sends it only so that a sequenced slot of the domain follows a dirty answer that it has taken without an answer buffer. The receiver ignores it (see `Data taken from the peer`_)
     - yes
   * - 24
     - ``SEM_OP``
     - header
     - semaphore (6), partition ID (4), operation (2), zero. Operation 0 try-acquire, 1 release, 2 subscribe, 3 unsubscribe. Tracker number of the requester
     - yes
   * - 25
     - ``SEM_RSP``
     - header
     - response (2), granted (1), zero. Tracker number of the ``SEM_OP``. Granted is 0 unless a try-acquire succeeded
     - yes
   * - 26
     - ``SEM_NOTIFY``
     - header
     - released (32), zero. Bit i stands for semaphore 32h + i, where h is the sender's die. Tracker number zero
     - no
   * - 30
     - ``RECOVERED``
     - header
     - zero. Recovery done after a home die reset
     - yes

Each domain's packets in each direction form one ordered stream. The sender
never reorders a domain's packets, so a header packet queued behind a data
packet waits for the next slot unless it rides in the data slot. The receiver
delivers each domain's packets in order and exactly once, and never pushes
back. A riding packet reaches its consumer one cycle after the data packet of
its slot, where a header slot would deliver its second packet, so it asks no
more of a consumer than a header slot does.

Sequence numbers, acknowledgements and replay
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Sequence numbers are four bits per domain and direction, start at 0 in a new
session and count header and data slots. A transmitter holds at most eight
unacknowledged slots per domain in its replay buffer. A domain with eight
unacknowledged slots sends null slots until an acknowledgement frees one.

The receiver checks the CRC at the end of every slot. A slot that fails is
charged to the domain that owns its position in the receive frame. Nothing in
it is delivered or believed, the domain's ``CRC_ERRORS`` counter increments and
a nak is raised for that domain. A good header or data slot is delivered when
its ``seq`` equals the domain's expected number. One that is ahead by 1 to 7
raises a nak and is discarded, and one that is behind (a duplicate) is
discarded. After raising a nak the receiver discards the domain's slots until
the expected number arrives, and does not raise another.

Every non-training slot of domain d carries d's acknowledgement for the other
direction, and the receiver takes it from every non-training slot that passes
the CRC in ``UP``: ``ack_seq`` is the last in-order sequence number delivered, and
``nak`` is set once per raised nak. A transmitter that receives an ack frees
every entry up to ``ack_seq``. One that receives a nak also rewinds and resends
every unacknowledged slot from ``ack_seq + 1``, in order, in the domain's own
slots, before any new slot of that domain. If the oldest unacknowledged slot of
a domain has waited ``REPLAY_TIMEOUT`` cycles without an acknowledgement, the
transmitter rewinds to it in the same way. A resent slot has the same kind,
sequence number and packets, with the current acknowledgement fields and a CRC
for the position it is sent in.

A replay entry is held from the build of its slot until the acknowledgement
comes back, about 70 cycles at the stated PHY delay. Eight entries therefore
carry 9 slots per frame, which a domain given 10 slots reaches (0.1125 lines
per cycle, 90% of k/80), and a domain keeps 95% of k/80 lines per cycle only
up to k = 9 slots per frame. No schedule may give a domain more than 9
slots. A switch to one that does is refused (reason 7 of
`Refusal`_). The direct write of the active schedule at the first
configuration is not checked, and a domain given more slots there is limited
by its replay entries.

Link bring-up
-------------

The link controller moves through these states, shown in ``STATUS.link_state``.

.. list-table::
   :header-rows: 1

   * - State
     - Value
     - Behavior
   * - ``RESET``
     - 0
     - Waits for ``phy_ready_i``. Transmits zero beats
   * - ``DESKEW``
     - 1
     - Holds ``phy_deskew_req_o`` until ``phy_deskew_done_i``. Transmits zero beats
   * - ``TRAIN``
     - 2
     - Sends a training slot in every slot and aligns to the peer's training slots
   * - ``UP``
     - 3
     - Sends normal slots
   * - ``DOWN``
     - 4
     - Entered from ``UP`` on a link failure. Lasts one cycle and goes to ``DESKEW`` (or ``RESET`` when ``phy_ready_i`` is low). Transmits the slots decided in ``UP``

A training slot has ``kind`` 3, zero ``seq`` and acknowledgement fields, and
the 162-bit ``lc_train_t`` payload in slot bits 595:434, that is beat 0 bits
83:0 and beat 1 bits 127:50. Slot bits 433:0 are zero. Its first field is the
sync word, which lets the receiver find beat 0.

.. list-table:: Training payload
   :header-rows: 1

   * - Slot bits
     - Field
     - Meaning
   * - 595:564
     - ``sync``
     - 0x4C435452
   * - 563:560
     - ``slot``
     - Index of this slot in the sender's transmit frame
   * - 559:528
     - ``epoch``
     - Epoch of that frame
   * - 527
     - ``die_id``
     - Sender's die ID
   * - 526
     - ``fresh``
     - Sender's fresh bit (see `Sessions`_)
   * - 525
     - ``timeout_expired``
     - Sender's link-down timeout has expired in this outage
   * - 524:517
     - ``session``
     - Session number. The proposed or echoed one while ``ready`` is 1, otherwise the sender's current one (``STATUS.session``, 0 after reset)
   * - 516
     - ``new_session``
     - Proposal or echo starts a new session. 0 while ``ready`` is 0
   * - 515
     - ``locked``
     - Sender's receiver is aligned
   * - 514
     - ``ready``
     - Die 0 proposes a start, or die 1 echoes one
   * - 513:482
     - ``start_epoch``
     - Proposed or echoed start epoch. 0 while ``ready`` is 0
   * - 481:466
     - ``expected_seq``
     - Next receive sequence number expected in each domain, 4 bits each, domain 3 in bits 481:478 and domain 0 in bits 469:466
   * - 465:434
     - ``schedule``
     - Sender's active schedule, laid out as ``SCHEDULE``

The receiver is aligned after two training slots in a row pass the CRC at
consistent positions. Die 1 then takes die 0's frame: from then on die 1
transmits beat b of its slot s in the cycle in which beat b of die 0's slot s
is on its ``phy_rx_data_i``, and its epoch equals die 0's. Die 1 holds its
calendar for up to 79 cycles once to get there. The phase between the two
dies' transmit frames is therefore the PHY's one-way delay, 16 cycles in the
testbench.

When both sides are aligned and their schedules match, die 0 proposes a start
epoch two frames ahead, die 1 echoes it with the same session decision, and
both enter ``UP`` at the start of that frame. A slot's content is decided two
slots before it is sent, so slots 0 and 1 of the start frame are still training
slots and normal slots start with slot 2. Die 0 counts only an echo whose
start epoch and session fields match its proposal. The echo must arrive within
the two frames, which holds for a PHY delay of up to 23 cycles each way.
Mismatched schedules keep both dies in ``TRAIN`` with
``STATUS.schedule_mismatch`` set and a ``SCHEDULE`` fault logged.

In ``UP`` the link goes ``DOWN`` when ``phy_ready_i`` falls, when 16 slots in
a row fail the CRC, when the same slot index fails the CRC in two consecutive
receive frames, when a good training slot arrives, or when software sets
``CTRL.retrain`` (which has no effect outside ``UP``). Every domain feels a link
failure, which the isolation rule allows.

The rule for one slot index catches schedules that differ in a few slots. The
CRC seed of a slot contains its owner, so a slot whose owner differs between
the two dies fails in every frame while the others pass. The link then goes
down in the second frame that carries the differing slot, trains again and
reports the mismatch as below. Two errors that hit the same slot index in
consecutive frames by chance also take the link down, and the session resumes
like after any other outage. Only slots received in ``UP`` count, and the
first frame of ``UP`` has no frame before it. Note that the peer's last training
slots are still in flight when a die enters ``UP``, so a training slot takes
the link down only after the first good non-training slot has been received,
or from the sixth cycle of the second receive frame of ``UP``. CRC errors
are counted, and naks raised, only in ``UP``.

Because a slot is decided two slots before it is sent, the transmitter
finishes the normal slots it decided in ``UP`` after the link has left it,
and then sends training slots. The last normal slot is decided at most five
cycles before the link leaves ``UP``. ``phy_tx_data_o`` is zero in every
cycle that follows a cycle in ``RESET`` or ``DESKEW``, which cuts short any
slot that these states overlap. When ``phy_deskew_done_i`` is still high,
``DESKEW`` lasts one cycle and only the beat two cycles after the link left
``UP`` is zero. The slot that holds it is cut short, and the last normal slot
then goes out whole with a good CRC, which a receiver still in ``UP`` takes
like any other slot. A slot cut short fails the CRC unless the beats it lost
were zero already, and the receiver discards it like any failed slot.

Sessions
~~~~~~~~

Reset sets a die's fresh bit. The bit is cleared by the first good
non-training slot that the die receives in ``UP``, which shows that the peer
entered the same session. At each bring-up die 0 decides from both dies' fresh
bits whether the link resumes the session or starts a new one, and die 1
follows.

* A resumed session keeps sequence numbers, replay buffers and queued packets.
  Each transmitter resends its unacknowledged slots from the oldest, and the
  receiver discards the duplicates, so every packet of both dies is delivered
  exactly once and in order, however long the link was down.
* A new session starts only when either die is fresh, that is after a die
  reset (a fresh die never accepts a resumed session). It restarts sequence
  numbers, empties the replay buffers and transmit queues and drops the old
  session's traffic on both sides. The session number increments.

A bit error in the last frames before the start can leave one die in
``TRAIN`` while the other enters ``UP``. The die in ``UP`` leaves it again when
the peer's training slots arrive. When the session was new, the fresh die has
then either stayed in ``TRAIN`` or received no slot in ``UP``, so it is still
fresh, and the next bring-up starts another new session on both dies. A die
that entered the first one alone has its session number incremented twice,
and its requests to the peer from the time in between complete with SLVERR
like any others outstanding at a new session. For example, die 0 resets, the
dies agree on a new session 2, and a bit error takes die 1's receive lock ten
cycles before the start frame. Die 0 enters ``UP`` in session 2 and goes
``DOWN`` when die 1's training slots arrive, still fresh. Die 0 then proposes
a new session 3, which both dies enter with every sequence number at 0.

When the link has been out of ``UP`` for ``LINKDOWN_TIMEOUT`` cycles, the
die's link-down timeout expires, once per outage. It sets
``IRQ_STATUS.session_timeout`` and the timeout-expired bit of the training
payload, which the next link-up clears. The bit is informative and has no part
in the session decision, so a link that comes back after the timeout resumes
the session like any other.

.. list-table:: Outstanding work across a link failure
   :header-rows: 1

   * - Event
     - Outcome
   * - Link down, back up before the timeout
     - Nothing is lost. Requests to the peer complete normally, later
   * - Link-down timeout expires
     - Every non-coherent read or write already handed to the transmit queue for the peer, whether or not it reached the wire, completes with SLVERR at once. Its tracker number stays out of use until the late response arrives, which is dropped, or until the peer die resets. Non-coherent requests not yet handed over, coherent requests and semaphore operations wait
   * - Link up after the timeout
     - The session resumes. The requests completed at the timeout are performed at the home in their usual order, and their responses are dropped at the requester. Everything else completes normally
   * - New session (reset of either die)
     - Requests to the peer still outstanding complete with SLVERR. The home finishes memory operations already issued for the peer and discards their responses. A peer-reset interrupt is raised when the peer was fresh. Semaphores and coherent requests are treated as described in `Resets and sessions`_ and `Sessions and resets`_

Semaphore operations wait because an SLVERR would tell the requester the
operation failed while replay still delivers it. A try-acquire answered
SLVERR and granted after the link came back would leave the semaphore held
by nobody.

Note that a write that completes with SLVERR at a link-down timeout is
performed at its home when the link comes back, unless a die resets first,
and a read completed that way may have been performed too. Software should
treat such an SLVERR as unknown.

For example, with ``LINKDOWN_TIMEOUT`` at 3,000, the link falls while tracker
5 holds a remote write on the wire and tracker 6 a remote read-unique. Both
wait. At the timeout the write gets B SLVERR, and tracker 5 stays out of use.
The link comes back after 5,000 cycles, replay delivers both requests to the
home, the write is performed and its WR_RSP is dropped on arrival, which frees
tracker 5. The read-unique is granted as usual.

Reconfiguration at epochs
-------------------------

Every table that decides which domain owns a resource, or how a domain's
requests are classified, has two copies: the active copy, which the bridge
uses, and a shadow copy, which software writes. Software writes the new tables
into the shadows of both dies, arms a switch for an epoch E on both, and at
the start of frame E both dies change over together. A domain therefore never
sees a table change at a moment that depends on another domain's traffic, and
no domain has to be idle while its tables change.

Shadowed tables
~~~~~~~~~~~~~~~

The shadow of a register at offset ``o`` is at offset ``0x1000 + o`` and has
the same layout and reset value. Reads of a shadow register return the shadow.

.. list-table:: Shadowed and immediate registers
   :header-rows: 1

   * - Register
     - Copies
     - Reason
   * - ``SCHEDULE``, ``HOME_CAL``, ``RSP_CAL``
     - Active and shadow
     - Calendars of shared resources
   * - ``TRK_GROUPS``, ``TRK_DRAIN``, ``SF_WAYS``, ``SF_DRAIN``
     - Active and shadow
     - Partitioned resources, handed over in two steps (see `Handing over tracker groups and filter ways`_)
   * - ``PARTITION[p]``, ``REGION_BASE[r]``, ``REGION_LIMIT[r]``, ``REGION_ATTR[r]``, ``WINDOW_BASE``, ``MEM_BASE``
     - Active and shadow
     - Classification of requests
   * - ``LABEL[i]``
     - Active and shadow
     - Label table of the check and of the semaphore rules
   * - ``CFG_LABEL``
     - Active only
     - Gates only APB writes, which no domain sees
   * - ``REPLAY_TIMEOUT``, ``LINKDOWN_TIMEOUT``
     - Active only
     - Act only after a link error, which may reach every domain
   * - Page tags (``TAG_CMD``), ``SEM_LABEL[i]``
     - Active only
     - Labels of single objects, with their meeting points given in `Meeting points`_
   * - ``IRQ_ENABLE``, ``SEM_IRQ_ENABLE``, ``CTRL``, ``SWITCH_*``, ``RECALL_STATUS``, ``REGION_RECALL``
     - Active only
     - Control and status

A write to the active register of a shadowed table (a direct write) changes the
active copy and the shadow together, in the cycle the APB transfer completes.
Direct writes are for the first configuration after reset, before traffic
starts. The first write that sets ``HOME_CTRL.enable`` locks them until the
next reset of the die (``HOME_CTRL.locked``). A direct write after that
returns PSLVERR, changes nothing and logs a ``CFG_WRITE`` fault with the
register's offset, also when ``enable`` has been cleared again. The lock
covers the active register of every shadowed table in the table above,
``LABEL[i]`` included. Shadow writes, the registers without a shadow and page
tag writes are not locked, and a tag write of a coherent word still recalls
(see `Page tag recall`_). A write to a shadow register changes only the
shadow.
While a switch is armed or busy (``SWITCH_STATUS.armed`` or ``busy``), a write
of ``SWITCH_EPOCH`` or a direct or shadow write of a shadowed register returns
PSLVERR and changes nothing.

Switch procedure
~~~~~~~~~~~~~~~~

#. Write the new tables into the shadow registers of each die. The shadows of
   the must-match tables (see below) must be equal on the two dies. The other
   tables belong to each die and may differ between the dies.
#. Write the switch epoch E into ``SWITCH_EPOCH`` on both dies. E must be at
   least 20 and less than 32,768 frames ahead of ``EPOCH`` when the arm is
   written.
#. Write 1 to ``SWITCH_CTRL.arm`` on both dies, with the link up. The arm sets
   ``SWITCH_STATUS.armed``. It is refused with PSLVERR, and logs a
   ``SCHEDULE`` fault with reason 4, 5 or 6, when E is out of range, the link
   is not up, a switch is already armed or busy, a tracker group or filter way
   changes owner without having drained, or the new tables revoke a permission
   on a coherent region that no region recall holds (see `Recall before a
   table switch`_).
#. Wait for ``SWITCH_STATUS.done`` or ``refused``, or for the interrupt.
   ``armed`` clears when the switch is decided, in frame cycle 71 of frame
   E - 1. A refusal shows at once. A switch taken sets ``busy`` from then to
   the end of frame E, and ``done``, the switch count and
   ``IRQ_STATUS.switch_done`` read set from frame cycle 0 of frame E + 1.

When the switch is taken, each die switches at its own frame E:

* the transmit schedule from slot 0 of its transmit frame E,
* the receive schedule from slot 0 of the frame of epoch E that it receives,
  which is the peer's transmit frame E,
* the home and response calendars from turn 0 of frame E,
* the tracker groups and drain bits for allocations in cycles of frame E and
  later,
* regions, partitions, window and memory bases and the label table for line
  requests accepted at the port, label checks started, memory requests issued
  and semaphore operations that reach ``lc_sem`` in frame cycle 0 of frame E
  or later.

Work already accepted keeps the tables it was accepted under: a request in a
tracker keeps its destination, and a response already selected for a turn
keeps it. After a switch the shadow registers read the same as the active
ones, so software changes only what it wants to change next time. The label
table shadow is brought up to date in the configuration cycles of ``lc_label``
after the switch, which takes at most 1,024 cycles from frame cycle 0 of E,
and ``SWITCH_STATUS.busy`` stays set until it has finished.

The must-match tables are ``SCHEDULE``, the region table (``REGION_BASE``,
``REGION_LIMIT`` and ``REGION_ATTR``) and the partition table. Both dies use
them for the same traffic: the schedule on the two ends of every slot, and the
region and partition tables at the requester and again at the home, which
classifies the peer's requests with its own copy. The die-own tables are
``HOME_CAL``, ``RSP_CAL``, ``TRK_GROUPS``, ``TRK_DRAIN``, ``SF_WAYS``,
``SF_DRAIN``, ``WINDOW_BASE``, ``MEM_BASE`` and the label table. Each of them
is used by one die only, for its own calendar, trackers, filter, address map
or label checks, so the peer never depends on it.

A switch whose shadow must-match tables equal the active ones changes only
die-own tables. Such a one-die switch is armed like any other, with the link
``UP``, and in frame cycle 71 of frame E - 1 the die takes it alone, whatever
the peer sends and whether or not the link is still ``UP``. The peer needs no
arm, and if the peer is armed for the same epoch it decides its own switch as
usual. For example, die 1 can move home turn 5 from domain 1 to domain 2 by
writing its ``HOME_CAL_LO`` shadow, ``SWITCH_EPOCH`` and ``SWITCH_CTRL.arm``,
and die 0 sees nothing of it.

Writing 1 to ``SWITCH_CTRL.disarm`` cancels an armed switch that has not been
decided, and changes no table. The cancelled switch is neither taken nor
refused on this die. A disarm written after the die's word for the period
that the decision uses was sampled (see `Decision`_) does not reach the peer,
which then takes a two-die switch alone. Writing 1 to ``SWITCH_CTRL.local``
takes the shadows at the start of the next frame on this die alone, transmit and receive
side together, without any agreement. It is allowed only while the link is not
``UP`` and is meant for a die that has been reset alone, or for a training
held by a schedule mismatch. A local switch with the link up is refused with
PSLVERR and reason 4.

As an example, software on both dies wants domain 3 to take slot 10 from
domain 2 while traffic runs. It writes 0x74646464 with bits 21:20 set to 3,
that is 0x74746464, into ``SCHEDULE`` + 0x1000 on both dies, reads ``EPOCH``
on die 0 (say 5,000) and writes 5,020 into ``SWITCH_EPOCH`` and 1 into
``SWITCH_CTRL`` on both dies. Slot 10 of frame 5,019 still carries domain 2's
traffic, and slot 10 of frame 5,020 is the first that carries domain 3's, on
both directions of the link. Both dies then read ``SWITCH_STATUS`` with
``done`` set and a switch count one higher.

Agreement with the peer
~~~~~~~~~~~~~~~~~~~~~~~

The dies agree on a switch over a control word that uses bit 85 of beat 0 of
every non-training slot (``ctl_n``, see `Link format`_). The bit is there in
every slot whatever its owner sends, so the agreement never takes or delays a
domain's slot, and its timing depends on no domain's traffic.

A control word is 128 bits and takes a period of eight frames, starting with
a frame whose epoch is a multiple of 8. Bit i of the word travels, inverted, in
slot ``i mod 16`` of the transmit frame whose epoch modulo 8 is ``i div 16``.

.. list-table:: Control word
   :header-rows: 1

   * - Bits
     - Field
   * - 127:96
     - Checksum of the active must-match tables
   * - 95:64
     - Checksum of the shadow must-match tables, zero when not armed
   * - 63
     - ``armed``
   * - 62
     - ``enabled``, a copy of ``HOME_CTRL.enable``
   * - 61:48
     - Zero
   * - 47:32
     - Bits 15:0 of ``SWITCH_EPOCH``, zero when not armed
   * - 31:0
     - ``SCHEDULE`` shadow, zero when not armed

The checksum of a set of must-match tables is the CRC of `Link format`_
(polynomial 0x04C11DB7, most significant bit first, no reflection and no final
inversion) with the initial value ``0xFFFFFFFF``, over 65 words of 32 bits as
their registers read: ``SCHEDULE``, ``PARTITION[0]`` to ``PARTITION[15]``, and
then ``REGION_BASE[r]``, ``REGION_LIMIT[r]`` and ``REGION_ATTR[r]`` for r from 0
to 15. The active checksum is taken over the active registers and the shadow
checksum over the shadow registers. The bridge computes both in every cycle,
and a read of ``TABLE_SUM`` or ``SHADOW_SUM`` whose setup cycle is at least two
cycles after the completion cycle of a table write returns the sums of the
written tables.

The word is sampled before the first slot of a period is built, so an arm
written during a period is sent from the next period on. Every field is taken
in the same cycle, so the checksums are those of the tables at the sample and
``enabled`` never goes out with the checksum of older tables. The receiver
assembles the peer's word of each period. The word is intact when all 128
slots of the period passed the CRC while the link was ``UP``, and
``PEER_WORD_LO`` to ``PEER_WORD_3`` show the last intact word.

Table checks
^^^^^^^^^^^^

At the end of every intact period each die compares the active checksum in
the peer's word with the one in the word it sent for the same period. When
both words have ``enabled`` set and the checksums differ, ``STATUS.table_mismatch``
is set, and otherwise it is cleared. Each rise of the bit logs a ``SCHEDULE``
fault with reason 8 and sets ``IRQ_STATUS.switch_refused``. The state of the
tables is compared, not the switches that led there, so any later switch or
first configuration that makes the tables equal clears the bit at the end of
the next intact period. Until both dies have set ``HOME_CTRL.enable`` nothing is
compared, which leaves room for the first configuration after a reset.

When the active must-match tables of the two dies start to differ in cycle c
(a switch taken on one die only, or a direct write), ``STATUS.table_mismatch``
and the fault are visible by cycle c + 1,600, provided that both dies have
``HOME_CTRL.enable`` set, the link is ``UP`` and every slot passes the CRC from
c on. The bit clears within the same bound after the tables become equal. A
period with a failed slot is not compared, and the next intact one is.

While the tables differ, traffic continues under each die's own tables, and
software should mend them with a switch as soon as the fault shows.

Decision
^^^^^^^^

Each die decides in frame cycle 71 of frame E - 1, from the last period that
ended before frame E - 1 began. A one-die switch is taken without a
comparison (see `Switch procedure`_). Otherwise the die compares the word it sent in that period with
the word it received from the peer for the same period, leaving out the active
checksum and ``enabled``. The switch is taken when the received word is intact
and equal to the sent word in these fields, and the sent word is armed with
epoch E. Because the shadow checksum is part of the comparison, a switch whose
shadow must-match tables differ between the dies is refused on both dies
(reason 9). The two dies compare the same pair of words, so they decide alike
unless a CRC error hides the peer's word from one die only, or a late disarm
cancels the switch on one die. In the first case one die switches and the
other refuses, and in the second the die that was not disarmed switches
alone.

After such a one-sided switch the active must-match tables differ. When the
schedules differ, the differing slots fail the CRC in every frame, the link
goes down in the second frame and trains again, and training reports the
mismatch (reason 0). Software then takes the schedule to both dies with a local
switch, which is allowed while the link is not ``UP``. When only the region or
partition tables differ, the link stays up and the table check reports
reason 8 within the bound above. Link errors may reach every domain, so this
does not break the isolation rule.

Refusal
~~~~~~~

A refused switch changes no table on that die and does not disturb traffic.
It sets ``SWITCH_STATUS.refused`` and its reason, logs a ``SCHEDULE`` fault
(``FAULT_LINE`` bits 15:0 the switch epoch, bits 19:16 the reason) and, for a
refusal in frame E - 1, sets ``IRQ_STATUS.switch_refused``. A refusal in
frame E - 1 clears ``armed``. An arm refused at the APB leaves an armed
switch armed, so a second arm written while the first is armed leaves
``SWITCH_STATUS`` bits 7:0 at 0x49 (armed, refused, reason 4). Reasons 0 and
8 are listed with the refusals because they log the same fault, but no switch
is refused and ``SWITCH_STATUS`` does not change.

.. list-table:: Refusal reasons
   :header-rows: 1

   * - Reason
     - Case
     - When
   * - 0
     - Schedules differ at training
     - When ``STATUS.schedule_mismatch`` rises
   * - 1
     - Peer word intact, but not armed, or armed for another epoch
     - Frame cycle 71 of frame E - 1
   * - 2
     - Peer word armed for E, but its schedule differs
     - Frame cycle 71 of frame E - 1
   * - 3
     - No intact peer word for the period (a CRC error in it, or the link not ``UP`` throughout)
     - Frame cycle 71 of frame E - 1
   * - 4
     - Arm written with E out of range, with the link not ``UP``, while armed or busy, or a local switch with the link ``UP``
     - APB write, answered with PSLVERR
   * - 5
     - Arm written while a tracker group or filter way changes owner between the active and shadow tables without being drained
     - APB write, answered with PSLVERR
   * - 6
     - Arm written while a page tag or region recall runs, or while the shadow tables revoke a permission on a coherent region of this home that no completed region recall holds (see `Recall before a table switch`_)
     - APB write, answered with PSLVERR
   * - 7
     - Arm or local switch written while the shadow ``SCHEDULE`` gives one domain more than 9 slots (see `Sequence numbers, acknowledgements and replay`_)
     - APB write, answered with PSLVERR
   * - 8
     - Active must-match tables differ from the peer's (see `Table checks`_)
     - When ``STATUS.table_mismatch`` rises
   * - 9
     - Peer word armed for E with the same schedule, but its shadow checksum differs
     - Frame cycle 71 of frame E - 1

An arm that fails more than one of the APB checks reports the first of
reasons 4, 5, 7 and 6 that applies.

A two-die switch armed on one die only is refused there with reason 1, and the
other die sees nothing. The same holds when the two dies were armed for different
epochs: each refuses its own. Reasons 4 to 7 carry the requester's domain and
partition ID like a ``CFG_WRITE`` entry. The other reasons carry domain 0 and
partition ID 0. At frame E - 1 the reasons are checked in the order 3, 1, 2
and 9, and the first that applies is reported.

Handing over tracker groups and filter ways
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A tracker group that moves to another domain is handed over in two switches,
so that the gaining domain gets it at a time set by configuration alone.

#. Set the group's bit in the ``TRK_DRAIN`` shadow and switch at epoch E1.
   From frame E1 the losing domain allocates no tracker of the group. Its
   requests already in the group complete as usual.
#. Read ``TRK_DRAINED``. Bit g is 1 when group g's drain bit is active and
   none of its eight trackers is in use (a tracker held back after a link-down
   timeout counts as in use until its late response has arrived or the peer
   die resets).
#. Write the new owner into the ``TRK_GROUPS`` shadow, clear the drain bit in
   the ``TRK_DRAIN`` shadow, and arm a switch for epoch E2. The arm is refused
   with PSLVERR (reason 5) unless every group whose owner differs between the
   active and the shadow ``TRK_GROUPS`` reads drained.
#. From frame E2 the gaining domain allocates in the group.

The group stays drained between the arm and E2, because its drain bit is
still active. For example, to move group 3 (trackers 24 to 31) from domain 1
to domain 2: write 0x0008 to ``TRK_DRAIN`` + 0x1000 and switch at E1, wait for
bit 3 of ``TRK_DRAINED``, then write 0xFEA95580 to ``TRK_GROUPS`` + 0x1000 and
0 to ``TRK_DRAIN`` + 0x1000 and switch at E2. Domain 1 can then hold at most 40
trackers from frame E1 and domain 2 at most 40 from frame E2.

Snoop filter ways follow the same two steps with ``SF_WAYS``, ``SF_DRAIN`` and
``SF_DRAINED``. The filter of a die tracks the lines of the die's own memory
that the peer holds. It has 1,024 sets of 16 ways, and bits 9:0 of a line's
offset select its set. Way w of every set belongs to the domain named by bits
2w+1:2w of the active ``SF_WAYS``, and only that domain's lines are tracked in
it. A peer read of a line that the filter does not hold places the line in
the lowest-numbered way of its set that the domain owns, that is empty and
whose drain bit is clear. When there is none, the home back-invalidates the
line of one of those ways (the victim, taken round robin per domain) and
reuses the way. With the default ``SF_WAYS``, for example, domain 1 owns ways
3 to 8, so the first six lines that the peer reads in one set of domain 1 sit
in ways 3 to 8 in the order of their reads. Because the gaining domain must
not find the losing domain's lines in the way, the home empties the way
between the two epochs.

#. Set the way's bit in the ``SF_DRAIN`` shadow and switch at epoch E1. From
   frame cycle 0 of frame E1 the losing domain (the owner of the way in the
   active ``SF_WAYS``) allocates no line in the way, neither as a free way nor
   as a victim. A line already in the way is still found by lookups until it
   is back-invalidated.
#. From frame E1 the home walks the 1,024 filter sets in the last cycle (turn
   cycle 3) of each of the losing domain's own home turns, one set per turn,
   from set 0 upward. When one of the domain's draining ways holds a line in
   the set, the home back-invalidates that line in the same way as the victim
   of a full set: it takes an entry of the domain's home transaction table,
   sends the peer a snoop-invalidate under it, writes a dirty answer to memory
   and marks the way empty. It takes one line per turn and stays on the set
   until no draining way of the domain holds a line there. A line with an open
   transaction or a held write-back or evict is left for a later turn, and so
   is every line while the domain's transaction table has no free entry.
#. Read ``SF_DRAINED``. Bit w is 1 when way w's drain bit is active and the
   way holds no line in any set, that is once a walk that started with the
   drain bit active has left set 1,023.
#. Write the new owner into the ``SF_WAYS`` shadow, clear the drain bit in the
   ``SF_DRAIN`` shadow, and arm a switch for epoch E2. The arm is refused with
   PSLVERR (reason 5) unless every way whose owner differs between the active
   and the shadow ``SF_WAYS`` reads drained.
#. From frame cycle 0 of frame E2 the gaining domain allocates in the way.

The drain takes a bounded number of the losing domain's home turns. Take W
draining ways of the domain that hold L lines at frame E1 (L is at most
1,024 x W), spread over S sets. Each of its turns from frame E1 moves the walk
to the next set or back-invalidates one line, and a turn that
back-invalidates the last such line of a set also moves the walk on.
``SF_DRAINED`` therefore shows the ways drained from the fourth cycle after the last
cycle of the domain's (1,024 + L - S)-th home turn counted from the first
turn of frame E1. A turn in which the walk has to wait is added to that
count. The walk waits for a busy line, for a free table
entry, and for room in the domain's peer snoops, because it reads a set only
while the domain has at most 29 of its 32 peer snoops outstanding. The walk starts
again from set 0 when the set of the domain's draining ways changes, and a
way already reported drained stays drained. For example, with the default
``HOME_CAL`` domain 0 has four turns per frame, and a single draining way of
domain 0 holding 300 lines holds them in 300 sets, so it is drained after
1,024 turns of domain 0, which is 256 frames or 20,480 cycles, when no turn
has to wait. Two lines in one set take one turn more than one line.

A walk never takes a slot, turn or table entry of another domain, so it is
invisible to them. A region recall cannot start while any drain bit is set
in the active ``SF_DRAIN`` (see `Recall before a table switch`_). A direct write of ``SF_WAYS`` or ``SF_DRAIN`` moves a way
at once with whatever lines it holds, and is meant for the first
configuration, before coherent traffic starts. A switch that takes a coherent
region away from its domain, or changes its home die or class, must follow a
recall of the region's lines (see `Recall before a table switch`_).

Recall before a table switch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A switch that revokes a permission on coherent lines could leave a dirty copy
that the new tables deny, and its write-back would be dropped. Before such a
switch the home recalls the lines, as for a tag change (see `Page tag
recall`_), and keeps new coherent requests away from them until the switch
epoch. We recall a whole region at a time, because the home cannot find the
pages that use a given label or partition without searching the tag store.

The home keeps no record of its own cluster, and a region can hold far more
lines than the snoop filter. The region recall therefore takes the peer's
copies from the snoop filter, and software on the home die cleans its own
cluster. The steps on the home die of region r are:

#. Write ``REGION_RECALL`` with ``region`` = r and ``start`` = 1. From the
   cycle after the transfer completes no coherent read-shared, read-unique or
   clean-unique of a page of region r starts at this home, local or peer
   (pages between ``REGION_BASE[r]`` and ``REGION_LIMIT[r]`` of the active
   table). ``RECALL_STATUS.region`` reads 1.
#. Clean and invalidate the local cluster's copies of the region with
   write-backs and evicts. They are not held.
#. The home walks the snoop filter in the region's domain's home turns (the
   lowest set bit of its domain set, as for a tag recall). In turn cycle 3 of
   each turn it reads one set of the domain's ways, from set 0 to the last
   set, and every way of that set that holds a line of the
   region (``S`` or ``U``) is recalled with a line start in turn cycle 2 of a
   later turn of the domain, one line per turn, with the refusals of a tag
   recall. A line start snoop-invalidates the local cluster as well, which
   catches a copy that software missed.
#. ``RECALL_STATUS.region_done`` reads 1 once the walk has passed the last
   set and every transaction of the region recall has closed. The walk takes
   one home turn of the domain per set plus one per recalled line, so at
   least 1,024 turns at the full size (256 frames for domain 0 with the
   default calendar).
#. Write the new tables into the shadows and arm the switch for epoch E as
   usual. The hold stays in place until frame cycle 0 of frame E, when the
   new tables take over and ``RECALL_STATUS.region`` and ``region_done``
   read 0. A refused or disarmed switch keeps the hold. Writing
   ``REGION_RECALL`` with ``release`` = 1 ends the hold without a switch.

The walk uses the filter walker of the way handover drain, and like it waits
in a turn where the domain has more than 29 of its 32 peer snoops
outstanding. While a found line waits for its start (a refused start is
offered again in the next turn), the walk reads no further set. The walk and
the hold use the region's base and limit as they were when the recall
started. ``RECALL_STATUS`` bits 19:16 keep the region number after the
recall has ended. A local switch ends the hold in the same way, in frame
cycle 0 of the frame after its frame end.

``REGION_RECALL`` with ``start`` = 1 returns PSLVERR, changes nothing and logs
a ``CFG_WRITE`` fault when region r of the active table is not valid,
coherent and homed on this die, when a tag or region recall runs or holds,
when a switch is armed or busy, or when any filter way has its drain bit set
in the active ``SF_DRAIN``. The last rule covers the drain phase of a way
handover, which runs between two switches with none armed, because the drain
walk and the region walk share one walker.

A write with ``release`` = 1 is refused in the same way while a switch is
armed or busy, because the arm relied on the hold. Otherwise it ends a region
recall in any step: a walk still running stops, and line starts already made
finish on their own. With no region recall it changes nothing. A write with
both ``start`` and ``release`` set is refused.

The arm (``SWITCH_CTRL.arm``, or ``local``) is refused with PSLVERR and reason
6 when a tag recall runs, when a region recall runs without ``region_done``,
or when a switch would revoke a permission on a coherent region of this home
that no completed region recall holds. A region counts here when it is valid,
coherent and homed on this die in the active table. The switch revokes on it
in these cases:

* the region is not valid, coherent and homed on this die in the shadow
  table, or differs there in its domain set, home die, base or limit,
* a partition that reaches the region has a revoking partition change, or a
  revoking label change (see `Revoking label and partition changes`_).

Because one region recall holds one region, a switch that revokes on two
coherent regions of this home cannot be armed. Software can take such a
change in steps, for example by recalling one region and switching it to
non-coherent first, then making the label change with the other region held.

For example, to give coherent region 5 of domain 1, homed on die 0, to
domain 2: on die 0 write 0x105 to ``REGION_RECALL``, clean domain 1's cluster
of the region, wait for ``RECALL_STATUS.region_done``, write the new
``REGION_ATTR[5]`` into its shadow on both dies and arm both dies. Domain 2's
first requests to the region start in frame E.

Revoking label and partition changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The home checks coherent requests against its own partition and label tables,
so the check below uses the tables of the die where it runs. A partition p
reaches a region when p is valid in the active partition table and its domain
is in the region's domain set. Its label ``Qa`` is the active label entry that
the active ``PARTITION[p]`` names, and ``Qs`` is the shadow label entry that
the shadow ``PARTITION[p]`` names. The hardware does not search the tag
store, so it takes every label entry that a page tag has named since reset as
a possible page label of every region. Every tag is 0 after reset, so entry 0
is always one of them. A tag counts from the APB write that names it, also
when that write starts a recall.

A partition change of p is revoking when the shadow ``PARTITION[p]`` differs
from the active one in ``valid``, ``domain`` or ``label_index``, or when
``Qs`` differs from ``Qa``. Any change of a requester's own label takes a read
or a write from some page label, so every such change counts, whatever the
table holds. For example, moving partition 4 from label 9 to label 12 is
revoking even when entries 9 and 12 hold the same value.

A label change of p is revoking when some such label entry i, with active value
``A`` and shadow value ``S``, lets p read a page of label ``A`` but not one of
label ``S``, or write a page of label ``A`` but not one of label ``S``, both
under the rules of `Label check`_ with ``Qa`` as the requester's label. An
entry whose change only adds permissions for every partition that reaches a
coherent region is not revoking.

As an example, partition 4 of domain 1 names label 9, which holds 0x00030001,
domain 1 owns coherent region 5 of this home, and no other partition reaches
a coherent region here. Label 20 holds 0x00010001 and some page carries tag
20, so partition 4 may read pages of label 20 and not write them. A shadow
value of 0x00030001 for label 20 keeps the read and adds the write, so it is
not revoking and the switch is taken without a recall. A shadow value of
0x00040001 takes the read away, so the arm is refused with reason 6 until a
completed region recall holds region 5.

The hardware keeps the label comparison up to date as the label entries are
written, using the ``Qa`` of each partition at the time of the write. A
direct write of ``PARTITION[p]``, or of the label entry that the active
``PARTITION[p]`` names, changes ``Qa``. When some label entry differs between
the active and shadow tables at that moment, p counts as having a revoking
label change until the next switch, or until no label entry differs any more.
A page tag write that names an entry for the first time since reset, while
that entry differs between the two tables, does the same to every partition.

The check covers regions homed on this die only. A partition change on a die
that requests a coherent region homed on the peer is caught at the home. The
partition tables must be equal on the two dies (see `Agreement with the
peer`_), so the home's check sees the same change and refuses the home's arm
with reason 6 unless a region recall holds the region. The home's control
word is then not armed, and the requesting die refuses the switch with
reason 1 in frame cycle 71 of frame E - 1. Neither die switches.

For example, partition p of domain 1 holds a modified line of coherent region
R, which is homed on the peer, and software moves p to domain 2 on both dies.
The peer refuses its arm with reason 6, this die refuses the switch with
reason 1, and the line stays where it is. Once a region recall on the peer
has taken this die's copies of R's lines and holds R, both arms are taken and
the switch goes through.

A partition whose domain changes must have no request outstanding at the
switch epoch, on either die. Software stops the partition's traffic and waits
for its responses before frame E. The hardware does not hold such requests,
because a hold would let one domain's traffic set the moment at which
another domain's tables change. A request that breaks the rule and starts at
its home in frame E or later finds a partition entry that names another
domain, and it is refused as in `Tables that disagree`_.

Tables that disagree
~~~~~~~~~~~~~~~~~~~~

A request is classified on its own die and served at its home with the home's
tables. The two can disagree at a legal epoch crossing, when a request
accepted in frame E - 1 starts at the home in frame E or later, after a
switch that one die took and the other refused, and when software has
written different tables on the two dies. The home therefore checks every
read and write it starts from its queues against its own tables as they are
in the start cycle, the tables that its label check uses. The request passes
when

* the first region of the home's table that holds the line's page is valid
  and homed on this die,
* that region is coherent for a read-shared, read-unique or clean-unique, and
  non-coherent for a plain read or write,
* the request's domain is in the region's domain set,
* the partition entry of the request's partition ID is valid and names the
  request's domain.

A request that fails is answered like one that the label check denies, in
exactly the cycle of the allowed answer (see `Label check`_ and
`Responses`_). A plain read is issued to memory and answered SLVERR with zero
data, a plain write is issued with every strobe low and answered SLVERR, and
a coherent request gets SLVERR, state ``I`` and no data, and no grant is
recorded. The home logs a ``REGION`` fault with the request's domain,
partition ID and line offset, unless the label check denied the request as
well, which logs its own fault instead. Nothing else changes, so a
disagreement never grants a copy, loses data or leaves a request waiting.

Write-backs, evicts, orphaned write-backs, the home's dirty writes and
recall starts are not checked. They return or collect data that the home
granted earlier, and refusing them would lose it. A write-back still meets
the label check (see `Responses`_).

.. list-table:: Requests under disagreeing tables, as the home sees them
   :header-rows: 1

   * - Case
     - Outcome
   * - Plain read or write of a line whose region is coherent at the home
     - Denied, SLVERR, ``REGION`` fault. Memory and snoop filter unchanged
   * - Coherent request for a line whose region at the home is non-coherent,
       semaphore, reserved or not valid, or for a page in no region
     - Denied, SLVERR, state ``I``, no data, ``REGION`` fault
   * - Region homed on the other die in the home's table
     - Denied, ``REGION`` fault
   * - Request's domain not in the region's domain set at the home
     - Denied, ``REGION`` fault
   * - Partition entry of the request not valid at the home
     - Denied by the label check, ``LABEL_READ`` or ``LABEL_WRITE`` fault
   * - Partition entry valid at the home, naming another domain
     - Denied, ``REGION`` fault
   * - Local request accepted in frame E - 1, started in frame E under new
       tables
     - Checked against the new tables. Served when they allow it, denied
       as above when they do not
   * - Write-back, evict or orphaned write-back of a line that the home no
       longer sees as coherent or as the requester's
     - Performed as usual. A write-back still needs the write rule

Registers
---------

The APB space is 64 KiB. Every register is 32 bits, reads are free and always
allowed, and undefined addresses read zero and ignore writes (OKAY). Every
write is checked against the configuration label: it is allowed when the
requester's label (partition entry of ``apb_pid_i``, or label entry 0 if that
entry is invalid) may write the label named by ``CFG_LABEL`` under the write
rule of the label check. A denied write returns PSLVERR, changes nothing and
writes a ``CFG_WRITE`` fault log entry. Every transfer completes within 16
cycles, counted from the setup cycle to the completion cycle, in every link
state and during die 1's calendar hold.

Shadowed tables and their switch registers are described in `Reconfiguration
at epochs`_.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4C430100
     - Block identification
   * - 0x004
     - ``DIE``
     - RO
     - strap
     - bit 0 die ID
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - bit 0 init_done, bits 3:1 link_state, bit 4 rx_locked, bit 5 schedule_mismatch, bit 6 peer_fresh (the peer's fresh bit when the link last entered ``UP``), bit 7 table_mismatch (see `Table checks`_), bits 15:8 session
   * - 0x00C
     - ``CTRL``
     - WO
     - 0
     - bit 0 retrain (pulse)
   * - 0x010
     - ``CFG_LABEL``
     - RW
     - 0
     - bits 7:0 label table index of the configuration label
   * - 0x014
     - ``EPOCH``
     - RO
     - 0
     - Current epoch
   * - 0x018
     - ``REPLAY_TIMEOUT``
     - RW
     - 400
     - bits 15:0 cycles
   * - 0x01C
     - ``LINKDOWN_TIMEOUT``
     - RW
     - 20000
     - bits 23:0 cycles
   * - 0x020, 0x024
     - ``WINDOW_BASE_LO``, ``_HI``
     - RW
     - 0
     - Address bits 31:28 in bits 31:28 of LO, bits 47:32 in bits 15:0 of HI
   * - 0x028, 0x02C
     - ``MEM_BASE_LO``, ``_HI``
     - RW
     - 0
     - Same layout, base of this die's memory for the window
   * - 0x030
     - ``SCHEDULE``
     - RW
     - 0x74646464
     - Owner of slot s in bits 2s+1:2s
   * - 0x034, 0x038
     - ``HOME_CAL_LO``, ``_HI``
     - RW
     - 0x61785617, 0x85
     - Owner of turn t in bits 2t+1:2t of LO (turns 0 to 15) and bits 2(t-16)+1:2(t-16) of HI
   * - 0x03C, 0x040
     - ``RSP_CAL_LO``, ``_HI``
     - RW
     - 0x61785617, 0x85
     - Same layout for the response calendar
   * - 0x044
     - ``TRK_GROUPS``
     - RW
     - 0xFEA95540
     - Owner of tracker group g (trackers 8g to 8g+7) in bits 2g+1:2g
   * - 0x048
     - ``IRQ_STATUS``
     - W1C
     - 0
     - bit 0 fault logged, bit 1 link up, bit 2 link down, bit 3 schedule mismatch, bit 4 peer reset, bit 5 session timeout (the link-down timeout expired), bit 6 switch done, bit 7 switch refused or ``STATUS.table_mismatch`` risen
   * - 0x04C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Same bits
   * - 0x050
     - ``FAULT_STATUS``
     - RW
     - 0
     - bit 0 valid (write 1 to clear), bit 1 overflow (cleared with valid), bits 6:4 kind (0 ``LABEL_READ``, 1 ``LABEL_WRITE``, 2 ``REGION``, 3 ``DECODE``, 4 ``CFG_WRITE``, 5 ``SCHEDULE``, 6 ``PORT``, 7 ``SEMAPHORE``), bits 9:8 domain, bits 15:12 partition ID
   * - 0x054
     - ``FAULT_LINE``
     - RO
     - 0
     - bits 21:0 line offset of the logged fault (other layouts for ``CFG_WRITE`` and ``SEMAPHORE``)
   * - 0x058
     - ``FAULT_COUNT``
     - RO
     - 0
     - Faults seen, saturating
   * - 0x05C
     - ``LINK_DOWN_COUNT``
     - RO
     - 0
     - Transitions out of ``UP``
   * - 0x060 + 4d
     - ``CRC_ERRORS[d]``
     - RO
     - 0
     - Failed slots charged to domain d, saturating
   * - 0x070 + 4d
     - ``REPLAYS[d]``
     - RO
     - 0
     - Rewinds of domain d, saturating
   * - 0x0C0
     - ``SWITCH_EPOCH``
     - RW
     - 0
     - Epoch of the next switch
   * - 0x0C4
     - ``SWITCH_CTRL``
     - WO
     - 0
     - bit 0 arm, bit 1 disarm, bit 2 local (pulses, see `Switch procedure`_)
   * - 0x0C8
     - ``SWITCH_STATUS``
     - RO
     - 0
     - bit 0 armed, bit 1 busy, bit 2 done, bit 3 refused, bits 7:4 reason of the last refusal, bits 15:8 switches taken (wrapping). Done and refused describe the last switch decided and clear when the next arm is taken
   * - 0x0CC, 0x0D0
     - ``PEER_WORD_LO``, ``_HI``
     - RO
     - 0
     - Last intact control word received from the peer, bits 31:0 and 63:32
   * - 0x0D4
     - ``TRK_DRAIN``
     - RW
     - 0
     - Bit g, no new allocation in tracker group g
   * - 0x0D8
     - ``TRK_DRAINED``
     - RO
     - 0
     - Bit g, group g draining and empty
   * - 0x0DC
     - ``SF_WAYS``
     - RW
     - 0xFEA95540
     - Owner of snoop filter way w in bits 2w+1:2w
   * - 0x0E0
     - ``SF_DRAIN``
     - RW
     - 0
     - Bit w, no new line in way w
   * - 0x0E4
     - ``SF_DRAINED``
     - RO
     - 0
     - Bit w, way w draining and empty
   * - 0x0E8
     - ``HOME_CTRL``
     - RW
     - 0
     - bit 0 enable, the home starts requests from the peer and from the local cluster. Bit 1 locked (read-only), set by the first write that sets enable and cleared only by a die reset, after which direct writes of shadowed tables are refused (see `Clock, reset and initialization`_)
   * - 0x0F0
     - ``TABLE_SUM``
     - RO
     - 0
     - Checksum of the active must-match tables (see `Agreement with the peer`_)
   * - 0x0F4
     - ``SHADOW_SUM``
     - RO
     - 0
     - Checksum of the shadow must-match tables
   * - 0x0F8, 0x0FC
     - ``PEER_WORD_2``, ``_3``
     - RO
     - 0
     - Last intact control word received from the peer, bits 95:64 and 127:96
   * - 0x080 + 4p
     - ``PARTITION[p]``
     - RW
     - 0
     - bit 31 valid, bits 9:8 domain, bits 7:0 label index
   * - 0x100 + 16r
     - ``REGION_BASE[r]``
     - RW
     - 0
     - bits 15:0 first page
   * - 0x104 + 16r
     - ``REGION_LIMIT[r]``
     - RW
     - 0
     - bits 15:0 last page, inclusive
   * - 0x108 + 16r
     - ``REGION_ATTR[r]``
     - RW
     - 0
     - bit 31 valid, bits 1:0 class (0 non-coherent, 1 coherent, 2 semaphore), bits 7:4 domain set, bit 8 home die
   * - 0x200
     - ``TAG_INDEX``
     - RW
     - 0
     - bits 12:0 tag word w, the tags of pages 8w to 8w+7
   * - 0x204, 0x208
     - ``TAG_DATA_LO``, ``_HI``
     - RW
     - 0
     - Tag of page 8w+k in bits 8k+7:8k of LO (k 0 to 3) and of HI (k 4 to 7)
   * - 0x20C
     - ``TAG_CMD``
     - WO
     - 0
     - 1 writes ``TAG_DATA`` to word ``TAG_INDEX``, 2 reads it into ``TAG_DATA``
   * - 0x210
     - ``RECALL_STATUS``
     - RO
     - 0
     - bit 0 tag (a page tag recall runs), bit 1 region (a region recall runs or holds), bit 2 region_done, bits 15:8 pages of the word recalled by the last tag recall (bit 8 + k for page 8w + k), bits 19:16 region of the last region recall (see `Page tag recall`_)
   * - 0x214
     - ``REGION_RECALL``
     - WO
     - 0
     - bits 3:0 region, bit 8 start, bit 9 release (pulses, see `Recall before a table switch`_). Reads 0
   * - 0x218
     - ``COH_RECOVERY``
     - WO
     - 0
     - bit d: recovery done for domain d after a peer die reset (pulse). A pulse counts only for a domain that has not sent recovery done since the last peer die reset, and the first session after the die's own reset is not counted as one
   * - 0x400 + 4i
     - ``LABEL[i]``
     - RW
     - 0
     - Label table entry i, confidentiality in bits 31:16, integrity in bits 15:0
   * - 0x900 + 4i
     - ``SEM_LABEL[i]``
     - RW
     - 0
     - Label of semaphore 32 x die + i (the 32 homed here), confidentiality in bits 31:16, integrity in bits 15:0
   * - 0x980 + 4i
     - ``SEM_STATE[i]``
     - RO
     - 0
     - Semaphore 32 x die + i: bit 31 held, bit 4 owner die, bits 3:0 owner partition ID (both zero when free), bit 8 + 4e + d set when (die e, domain d) subscribes
   * - 0xA00 + 8d
     - ``SEM_PENDING_LO[d]``
     - W1C
     - 0
     - Bit i, notification of semaphore i pending for domain d
   * - 0xA04 + 8d
     - ``SEM_PENDING_HI[d]``
     - W1C
     - 0
     - Bit i, notification of semaphore 32 + i pending for domain d
   * - 0xA20
     - ``SEM_IRQ_ENABLE``
     - RW
     - 0xF
     - Bit d enables ``irq_domain_o[d]``
   * - 0x1000 + o
     - Shadows
     - RW
     - As the active register
     - Shadow of each shadowed register at offset o (0x020 to 0x044, 0x080 to 0x1FC, 0x400 to 0x7FC, 0x0D4, 0x0DC and 0x0E0)

The fault log keeps the first fault until software clears ``valid``. Later
faults set ``overflow`` and increment ``FAULT_COUNT``. When several faults
reach an empty log in one cycle, the log keeps the first of them in this
order and sets ``overflow``: ``REGION`` or ``DECODE``, ``LABEL_READ`` or
``LABEL_WRITE``, ``PORT`` of R, ``PORT`` of B, ``PORT`` of coherent answers,
``SEMAPHORE`` from the link, ``SEMAPHORE`` from the local trackers,
``SCHEDULE`` from ``lc_lctl``, ``PORT`` of snoops, ``REGION`` from
``lc_home``, and last ``CFG_WRITE`` or ``SCHEDULE`` from ``lc_cfg``. Every one of them is counted.

.. list-table:: Fault kinds, their sources and fields
   :header-rows: 1

   * - Kind
     - Name
     - Written for
     - Source
     - ``FAULT_STATUS`` domain and partition ID
     - ``FAULT_LINE``
   * - 0
     - ``LABEL_READ``
     - A read denied by the label check at its home
     - ``lc_label`` of the home die, when the result leaves the check
     - Domain and partition ID of the request
     - Line offset
   * - 1
     - ``LABEL_WRITE``
     - A write denied by the label check at its home, or a coherent
       read-unique or clean-unique that passes the read rule and fails the
       write rule
     - As ``LABEL_READ``
     - As ``LABEL_READ``
     - Line offset
   * - 2
     - ``REGION``
     - An AXI burst classified SLVERR, semaphore shape errors included, or
       a read or write that the home's tables refuse (see `Tables that
       disagree`_)
     - ``lc_port``, when the burst's first line leaves for the trackers.
       ``lc_home`` of the home die, when the label result of the refused
       request returns
     - Domain of the burst (``pid[1:0]`` when its partition entry is invalid) and ``AxUSER``
     - Line offset of the burst's first line
   * - 3
     - ``DECODE``
     - An AXI burst classified DECERR
     - As ``REGION``
     - As ``REGION``
     - As ``REGION``
   * - 4
     - ``CFG_WRITE``
     - A denied APB write, a direct write of a shadowed table after ``HOME_CTRL.locked`` is set, or a ``TAG_CMD`` or ``REGION_RECALL`` write refused during a recall
     - ``lc_cfg``
     - Domain of the requester's partition (0 when invalid) and ``apb_pid_i``
     - Bits 15:0 the byte offset of the register
   * - 5
     - ``SCHEDULE``
     - A schedule mismatch at training, a refused switch, or tables that differ from the peer's (see `Refusal`_)
     - ``lc_lctl`` for reasons 0 to 3, 8 and 9, ``lc_cfg`` for reasons 4 to 7
     - Reasons 4 to 7: as ``CFG_WRITE``. The others: domain 0 and partition ID 0
     - Bits 15:0 bits 15:0 of ``SWITCH_EPOCH`` (zero for reasons 0 and 8), bits 19:16 the reason
   * - 6
     - ``PORT``
     - A run of stall cycles on R, B, the coherent answers or the snoops
     - ``lc_port``
     - See `Response backpressure`_
     - See `Response backpressure`_
   * - 7
     - ``SEMAPHORE``
     - A failed semaphore operation
     - ``lc_sem`` of the semaphore's home die
     - See `Errors and faults`_
     - See `Errors and faults`_

A reason 0 entry is logged once each time ``STATUS.schedule_mismatch`` rises,
and a reason 8 entry once each time ``STATUS.table_mismatch`` rises.
Every entry, logged or only counted, increments ``FAULT_COUNT`` and sets
``IRQ_STATUS.fault``. A switch refused at its epoch (reasons 1 to 3 and 9)
and a rise of ``STATUS.table_mismatch`` (reason 8) also set
``IRQ_STATUS.switch_refused``, and a mismatch at training also sets
``IRQ_STATUS.schedule_mismatch``. A fault reported by its source in cycle c is
visible in ``FAULT_STATUS``, ``FAULT_LINE``, ``FAULT_COUNT`` and
``IRQ_STATUS`` from cycle c + 2.

A ``PARTITION`` write also updates the home's copy of the partition's label
(see `Label rules`_), so an allowed ``PARTITION`` write takes as long as a
``LABEL`` write. Writes to ``SEM_PENDING`` are checked against the
configuration label like every other write.

Meeting points
--------------

.. list-table:: Requests that meet on one address or resource
   :header-rows: 1

   * - Case
     - Outcome
   * - Two writes of one domain from one die to the same line
     - Performed in AW order (see `Memory port`_)
   * - Writes of one domain from two dies to the same line
     - Performed in the order they reach the home, which the ports do not show, so the order is free while both are in flight (see `Memory port`_)
   * - Writes of two domains to the same line
     - Order free. Each write is performed whole (bytes of one line request are never mixed with another's)
   * - A read and a write to the same line in flight together
     - Order free. A read that starts after the write's B response sees the write
   * - A tag or label write and an access to that page in flight
     - Accesses whose check started before the APB write completed use the old value, later ones the new value. A tag write of a coherent word applies when its recall ends instead (see `Page tag recall`_)
   * - An AR and an AW of one domain in the same cycle
     - Both accepted when both flags are set. R and B order is independent
   * - Requests of different domains in the same cycle
     - Each is accepted by its own domain's flag. Neither affects the other's timing
   * - Two semaphore operations on one semaphore reaching its home in the same cycle
     - The one from the link first, the local one sees its result (see `Semaphore unit and ordering`_)
   * - Semaphore operations on one semaphore in different cycles
     - Applied in the order they reach the home's semaphore unit, whatever the order of their AXI requests
   * - A ``SEM_LABEL``, ``PARTITION`` or ``LABEL`` write and a semaphore operation in flight
     - An operation that reaches the semaphore unit in or after the cycle the APB write completes uses the new value
   * - A release decided, or its ``SEM_NOTIFY`` delivered, in the completion cycle of a ``SEM_PENDING`` clear of its bit
     - The bit stays set (see `Notifications and interrupts`_)
   * - A table switch and requests in flight
     - A request keeps the tables it was accepted or started under. Anything accepted, allocated, started or selected in frame E or later uses the new tables (see `Switch procedure`_)
   * - A request whose die and home disagree on its class, region or domain, at a switch epoch or after a one-sided switch
     - The home's tables in the start cycle decide, and a request they refuse is denied at the normal time with a ``REGION`` fault (see `Tables that disagree`_)
   * - A peer write or write-back held while ``HOME_CTRL.enable`` is 0, and a local access to its line
     - The local access waits. A local read starts after the held write's memory B response, a local write after the held write (see `Clock, reset and initialization`_)
   * - A coherent request or write-back of a line whose data the home has taken from the peer, before the peer has acknowledged the confirmation
     - The request waits at the home until that acknowledgement arrives or a die resets (see `Data taken from the peer`_)
   * - A direct write of a shadowed table after ``HOME_CTRL.enable`` was first set
     - PSLVERR, nothing changes, ``CFG_WRITE`` fault, also after ``enable`` was cleared again
   * - A partition whose domain changes at a switch, and its outstanding requests
     - Not allowed. Software lets them complete before frame E. One that starts at its home in frame E or later is denied with a ``REGION`` fault

Performance targets
-------------------

These are the customer's figures. With the PHY at 16 cycles each way and
memory at 100 cycles to its first beat:

* domain 0's remote 64-byte read takes at most 240 cycles from AR accepted to
  the last R beat, and its spread over all arrival phases is at most 40 cycles,
* a domain holding k slots sustains at least 95% of k/80 lines per cycle,
* one CRC error adds at most 160 cycles to a transaction of the affected domain
  and nothing to any other domain.

The README lists the measured values and the make target that measured them.
