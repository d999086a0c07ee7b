AXI read and write channels
===========================

``rnv_axi_rd`` and ``rnv_axi_wr`` are the only units that drive ``m_axi_*``. The
read unit shares the AR channel among three clients, one read ID each, and routes
R beats back by ID. The write unit shares AW and W among three sources on the
single write ID 0, keeps the W beats in AW order, routes each B response back to
its source and counts writes issued and acknowledged for the completion fences.

Every burst is INCR with ``arsize``/``awsize`` 5. Address, length and tag come
from the clients unchanged; the units never split or merge bursts.

Read channel
------------

==========  ==========  ================================
read ID     client      port prefix
==========  ==========  ================================
0           SQ fetch    ``fetch_ar_*``, ``fetch_r_*``
1           PRP lists   ``list_ar_*``, ``list_r_*``
2           H2M data    ``data_ar_*``, ``data_r_*``
==========  ==========  ================================

A round-robin arbiter over the three ``*_ar_valid`` inputs loads one request into
the AR output register, which drives ``m_axi_ar*``. The register is loaded only
when it is empty, so a client's ``*_ar_ready`` depends on flops, the hold inputs
and the arbiter, and never on ``m_axi_arready``. The price is one address every
two cycles at most, far above what the clients need.

R beats are not registered. ``*_r_valid`` is ``m_axi_rvalid`` decoded by
``m_axi_rid``, all three clients see ``m_axi_rdata``, ``m_axi_rresp`` and
``m_axi_rlast`` directly, and ``m_axi_rready`` is the ready of the client named by
``m_axi_rid``. A beat with ID 3 is accepted and discarded so that a faulty bridge
cannot stall the other IDs; the checker flags it.

``rd_idle`` is high when no address waits in the output register and the count of
accepted addresses less last beats is zero. The count is 6 bits wide, enough for
the 4 fetch reads, the PRP reads and the 16 data reads that can be open.

Write channel
-------------

========  =====  ============================  ================  ==============================
source    index  ports                         ``awlen``         W beats
========  =====  ============================  ================  ==============================
M2H data  0      ``m2h_aw_*``, ``m2h_w_*``     ``m2h_aw_len``    ``m2h_aw_len`` + 1, the last
                                                                 marked by ``m2h_w_last``
CQ entry  1      ``cq_aw_*``, ``cq_w_*``       0                 one, ``wlast`` = 1
MSI-X     2      ``msg_aw_*``, ``msg_w_*``     0                 one, ``wlast`` = 1
========  =====  ============================  ================  ==============================

A round-robin arbiter over the three ``*_aw_valid`` inputs accepts one whole write
at a time. Accepting it loads the AW output register, adds one to
``wr_issue_count`` and pushes the source index into two 16-place queues:

* the order queue, whose head selects the source whose W beats are taken next; the
  entry is removed with the last beat of that write;
* the response queue, which also holds the M2H tag; the entry is removed with the
  B response of that write.

A write is accepted only while the AW register is empty and both queues have room,
so at most 16 writes are accepted and not yet acknowledged. Because only one ID
is used, B responses return in acceptance order and the head of the response
queue names the write that each response belongs to.

W beats pass through one skid buffer, so that no ready path runs from
``m_axi_wready`` to a source. A source's ``*_w_ready`` is the skid buffer's
registered ready, qualified by the order queue's head. A source may raise its W
beats before its AW is accepted; they wait until the order queue reaches it.

The W beats of a write can reach the bus before its AW when the host holds
``m_axi_awready`` low, as AXI4 allows. The AW never waits for W, so a host that
waits for the address before taking data only stalls W.

Responses and errors
--------------------

``m_axi_bready`` is high whenever the unit is out of reset. Every response is
registered, and in the cycle after it ``wr_ack_count`` shows the new value
together with any error pulse for that write:

==================  ============================================================
write               error response (``bresp`` not OKAY)
==================  ============================================================
M2H data            ``wr_err_valid`` with ``wr_err_tag`` = the write's tag
CQ entry            ``wr_fatal_valid`` with ``wr_fatal_msix`` = 0
MSI-X               ``wr_fatal_valid`` with ``wr_fatal_msix`` = 1
==================  ============================================================

Both counts are 8 bits and wrap. ``wr_issue_count`` - ``wr_ack_count`` never
exceeds 16.

``wr_idle`` is high when the response queue and the order queue are empty and no
address waits in the AW register, that is when every accepted write has its
response.

Holds
-----

While ``ctl_stop`` is high or ``bus_master_enable`` is low, neither unit accepts
a new address from a client. An address already in an output register stays on
the bus until taken, W beats of accepted writes keep flowing, and R beats and B
responses are taken as usual.

State
-----

==========================  =====  ==============================================
item                        flops  purpose
==========================  =====  ==============================================
read AR register            75     ID, address, length, valid
read count and pointer      10     open reads, arbiter mask, live flag
write AW register           73     address, length, valid
write order queue           46     16 places of 2 bits, pointers, count
write response queue        158    16 places of source and tag, pointers, count
W skid buffer               581    two places of data, strobe and last, flags
write counts and pulses     30     counts, error and fatal pulses, arbiter mask
==========================  =====  ==============================================

Synthesis of each unit alone at 333 MHz gives 85 flops for the read unit and 885
for the write unit, and both close timing with 0.7 ns or more to spare. Their
longest paths run from a client's valid through the arbiter to the ready of
another client.

Verification
------------

The checkers ``rnv_axi_rd_checker`` and ``rnv_axi_wr_checker`` assert stable bus
handshakes, the fixed ``arsize``, ``awsize``, ``awburst`` and ``awid``, that
``m_axi_bid`` is 0, one grant at a time and none while held, that each granted
address appears on the bus next, that R beats arrive only for open reads of a
known ID and reach the named client, ``wlast`` at each burst's length, the queue
limits, the count difference, error pulses with the count step, and both idle
flags.

The testbench ``tb_axi`` drives both units at once with random clients and
sources, a host model with random ready, interleaved R beats across IDs,
in-order B responses with random delays up to 120 cycles and random error
responses. It checks every address and beat against the order in which the
clients and sources handed them over, R data, response and last per client, the
issue and acknowledge counts, error and fatal routing, holds under random
``ctl_stop`` and ``bus_master_enable``, both idle flags, round-robin fairness on
reads, the outstanding-write limit being reached, and reset in mid-traffic.
