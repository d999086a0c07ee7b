Interrupt unit
==============

``rnv_irq`` holds the 33-vector MSI-X table, the pending bits and the coalescing
counters. Completion events from the completion engine count against their
vector. A vector that fires sets its pending bit, and a message engine sends one
message for each pending vector that is unmasked while the function is enabled.
Host table accesses and message reads share the table's single RAM port.

Table and window
----------------

The table is a 256 x 32 single-port RAM. Dword ``n`` of vector ``v`` is at RAM
address ``4v + n``. The mask bit of each vector is held only in a flop, so
vector control writes never reach the RAM.

===================  ===========  ==============================================
window index         access       behaviour
===================  ===========  ==============================================
4v + 0, v <= 32      RW           message address low, stored as written; bits
                                  1:0 are ignored when the message is sent
4v + 1, v <= 32      RW           message address high
4v + 2, v <= 32      RW           message data
4v + 3, v <= 32      RW           vector control: bit 0 is the mask flop (reset
                                  1), bits 31:1 read 0; a write changes the mask
                                  only when ``wstrb[0]`` is set
0x084 to 0x3FF       RO           read 0, writes ignored (vectors 33 to 255)
0x400                RO           pending bits of vectors 0 to 31
0x401                RO           bit 0 is the pending bit of vector 32
0x402 to 0x7FF       RO           read 0, writes ignored
===================  ===========  ==============================================

Writes to dwords 0 to 2 honour ``msix_req_wstrb``. A write with a partial strobe
reads the dword, merges the bytes and writes it back. A write with no strobe bit
set is answered and changes nothing.

Host accesses
-------------

The unit takes one access at a time. ``msix_req_ready`` is high only while no
access is open, and the response pulse comes 2 to 8 cycles after the request is
accepted.

=======================  ======================  ====================================
access                   RAM cycles              response after acceptance
=======================  ======================  ====================================
mask, PBA, out of range  none                    2 cycles
read of dword 0 to 2     1 read                  4 cycles, plus any wait for the port
full write               1 write                 3 cycles, plus any wait for the port
partial write            1 read, 1 write         5 cycles, plus any wait for the port
=======================  ======================  ====================================

A PBA read returns the pending bits as they are one cycle after acceptance. A
mask write takes effect at the end of that cycle.

Coalescing
----------

Vectors 1 to 32 have an 8-bit completion count and an 8-bit age in ticks. A tick
is a one-cycle pulse every ``cfg_tick_div`` + 1 cycles (every cycle for 0). In
each cycle, with ``e`` an event for the vector, ``k`` the tick, ``c`` the count
and ``a`` the age held at the start of the cycle, the vector fires when either
rule holds:

* ``e`` and (``cfg_coal_disable[v]`` or ``cfg_coal_time`` = 0 or
  ``c`` >= ``cfg_coal_thr``), which is the (THR + 1)th completion;
* ``k`` and ``c`` != 0 and ``a`` + 1 >= ``cfg_coal_time``.

Firing clears the count and the age. Otherwise an event adds one to the count,
and a tick adds one to the age when ``c`` was already non-zero, so a tick in the
cycle of the first completion does not count. Vector 0 fires on every event.
Because the compares are "at least", lowering THR or TIME while completions are
counted fires the vector at its next event or tick. Events for vectors above 32
are ignored.

Messages
--------

A fired vector sets its pending bit. A vector is eligible when it is pending,
its mask flop is 0, ``msix_enable`` is 1 and ``msix_function_mask`` is 0. The
message engine picks among eligible vectors round robin and runs these steps.

=====  ============  =======================================================
step   state         action
=====  ============  =======================================================
1      idle          pick a vector
2      read low      read dword 0 (the engine owns the port)
3      read high     read dword 1, capture dword 0
4      read data     read dword 2, capture dword 1
5      check         capture dword 2; if the vector is still eligible, go to
                     send, otherwise go back to idle and leave it pending
6      send          ``msg_aw_valid`` and ``msg_w_valid`` until both are
                     accepted; the pending bit clears when the AW is accepted
=====  ============  =======================================================

The message address is {dword 1, dword 0 bits 31:2, 00}. The data dword is placed
in lane ``addr[4:2]`` with a 4-byte strobe, and the other lanes are zero.

The check in step 5 is the commit point. A mask, function mask or disable that
takes effect by then stops the message, and the bit stays pending until the
vector is eligible again. A message that has passed the check is always sent.

If a vector fires in the cycle its message AW is accepted, the pending bit is
cleared. The completion behind that event had its AW accepted before the
message, so the message already covers it.

Port sharing
------------

The message engine owns the RAM port in steps 2 to 4. A host access that needs
the port waits while the engine is in those steps, which is at most 3 cycles, and
takes the port in any other cycle. The engine spends at least two cycles (check
and idle) outside those steps between two message reads, so neither side
starves. The three message reads are consecutive, so a message never mixes old
and new dwords of one entry.

Reset and controller clear
--------------------------

``rst`` clears every pending bit, count, age and the tick counter, and sets every
mask flop. The RAM is not reset, so table dwords read back undefined until they
are written.

``ctl_clear`` clears the pending bits, counts, ages, tick counter, round-robin
pointer and message engine. A message offered but not accepted is dropped, as
the write unit is cleared in the same cycle. Mask flops, the table and a host
access in progress are kept.

State
-----

=================================  =====
item                               flops
=================================  =====
counts and ages, vectors 1 to 32   512
pending and mask bits              66
round-robin pointer                33
tick prescaler                     17
message engine                     105
host access                        85
=================================  =====

Synthesis of the unit alone, with the table as a macro, gives 823 flops.

Checker
-------

``rnv_irq_checker`` is bound to every instance and asserts the following:

* The window request is held until accepted, one access is open at a time,
  each response answers an open access, and it comes within 12 cycles.
* AW and W of a message are held stable until accepted.
* A message starts only for a vector that was pending and unmasked with MSI-X
  enabled and the function unmasked in the cycle before ``msg_aw_valid`` rose.
  The vector stays pending while its message is offered, and its bit is clear
  after the AW is accepted.
* The message strobe and data cover exactly lane ``addr[4:2]``, and address bits
  1:0 are 0.
* Events name a vector below 33.
* A non-zero age implies a non-zero count.
* The message engine and a host access never use the RAM port in the same cycle.
* Every valid and ready output is low in reset.

Unit test
---------

``tb_irq`` in ``dv/unit/irq`` runs with the file list ``dv/unit/irq/tb.f``. Its
model keeps the table, the mask bits, and the count, age, tick and pending bit of
every vector cycle by cycle from the rules above. The test runs these phases:

#. Fill the table, write ignored indices, and read back every index of vectors 0
   to 39 and of the PBA.
#. Write random dwords with random strobes and read them back.
#. Fire vectors with every vector masked under four settings of threshold, time,
   prescaler and disable bits, and poll the PBA. Each PBA bit must match the model
   in a cycle while the read is open.
#. Unmask, then send messages while vectors are masked and rewritten, the
   function mask and enable toggle, and the sink's ready rate and the coalescing
   settings change. Every message must name a vector that the model holds
   pending and eligible, with the address and data of the table model. An
   eligible vector may not wait more than 1,500 cycles.
#. Clear with a message waiting at a stopped sink, then check that nothing is
   pending.
#. Reset in mid-traffic with an access waiting in the first cycle after reset.
#. Drain with every vector eligible and check that every pending bit is clear.

The test also requires every firing rule (count, age and at once) to be seen
more than 50 times.
