Rings and interrupt
-------------------

In the ring build, software passes commands through a submission ring and
receives results through a completion ring, both in host memory. The
descriptor and the completion entry are those of the host memory structures
section. The ring registers are in the global register block.

Submission ring
~~~~~~~~~~~~~~~

The submission ring is ``SQ_SIZE`` descriptors of 64 bytes from ``SQ_BASE``,
which is 64-byte aligned. Software writes descriptors at its tail and then
writes the new tail to ``SQ_TAIL``. The block reads descriptors from its head
up to the tail, in order, and ``SQ_HEAD`` counts each descriptor when the front
end takes it, which can be delayed while no tag is free. An empty ring has head
equal to tail, so software keeps at most ``SQ_SIZE`` - 1 descriptors in the
ring. The block does not detect a tail that overruns the head.

Descriptors are fetched in bursts of up to four, two 256-bit beats per
descriptor with dword 0 in bits 31:0 of the first beat. A burst stops at the
tail, at the end of the ring and at a 4 KiB boundary, and one burst is in
flight at a time. Up to four descriptors can be held inside the block ahead of
``SQ_HEAD``, so software must not change any slot from the head to the tail.
A slot may be reused as soon as ``SQ_HEAD`` has passed it.

A tail write may arrive in any clock, including the clock in which the head
wraps from ``SQ_SIZE`` - 1 to 0. The new tail and the new head both take
effect, and fetching continues up to the new tail across the wrap.

Completion ring
~~~~~~~~~~~~~~~

The completion ring is ``CQ_SIZE`` entries of 16 bytes from ``CQ_BASE``, which
is 16-byte aligned. The block writes the entries in ring order from the tail,
with ``phase`` set to 1 in the first pass over the ring and inverted on every
later pass, and with ``sq_head`` equal to ``SQ_HEAD`` in the clock the entry
is taken from the front end. Software reads entries from its head while their
phase matches the current pass, and writes the new head to ``CQ_HEAD`` to
release the slots.

Entries are written in bursts of 1 to 8 consecutive slots. A burst never
crosses the end of the ring or a 4 KiB boundary, and it writes only slots that
software has released. Its beats are 32-byte aligned and their strobes cover
the 16 bytes of each entry written, so the first beat can carry the upper half
alone and the last beat the lower half alone. A burst is started as soon as an
entry is waiting and fewer than four bursts are in flight, and it takes every
waiting entry up to the limits above. Under light traffic most bursts
therefore carry one entry.

Completion writes use the AXI IDs 0 to 3, one for each burst in flight, and
their write responses may return in any order. Descriptor fetches use read ID
0. ``CQ_TAIL`` advances over an entry only when the write response of its
burst has been taken and every earlier entry has been passed, at one entry per
clock. An entry behind ``CQ_TAIL`` is therefore always in host memory, while an
entry ahead of it may already be in memory with the current phase.

The block keeps one slot free, so the ring holds at most ``CQ_SIZE`` - 1
entries that software has not released. With that many it takes no entry
until a ``CQ_HEAD`` write releases a slot. Completed
commands keep their tags meanwhile, so intake stops once no tag is free, and
nothing is lost.

A command's tag returns to the pool in the clock in which ``CQ_TAIL`` passes
its entry. The order of the completion entries of different commands is free.

Errors
~~~~~~

An error response on a descriptor fetch sets ``GLOBAL_STATUS.SQ_ERROR``. The
descriptors before the failing one are passed on normally, the failing one and
every later one are dropped, ``SQ_HEAD`` stops at the failing descriptor, and
no further descriptor is fetched, whatever the later tail writes.

An error response on a completion write sets ``GLOBAL_STATUS.CQ_ERROR``. No
further burst is started and no further entry is taken. ``CQ_TAIL`` stops at
the first entry of the failing burst, and none of its entries counts as
written. Bursts ahead of it in the ring are still passed normally when their
responses arrive, and bursts behind it may reach memory but are never counted.
The tags of every entry not passed stay held. When several bursts fail,
``CQ_TAIL`` stops at the first of them in ring order.

Each error sets the interrupt status once, when it appears. Both are cleared only by a reset.

Interrupt
~~~~~~~~~

The interrupt status counts the completion entries written to the ring since
it was last set (at most 255 are counted). It is set when the count reaches
``THRESHOLD``, where 0 and 1 both mean every entry. With ``IRQ_TIMER`` not 0
it is also set once ``IRQ_TIMER`` clocks have passed since the first counted
entry was written. Every time it is set, the count and the timer restart from
zero. A write of 1 to ``IRQ_STATUS.PENDING`` clears it, but if it is set again
in the same clock it stays set. ``irq`` is high while the status is set and
``ENABLE`` is 1. ``ENABLE`` does not affect the counting.

An entry is counted in the clock in which ``CQ_TAIL`` passes it. In clocks,
let the write response of a burst be taken in clock c while every earlier
entry has already been passed. Its entries are then counted in clocks c + 2,
c + 3 and so on, one per clock. With a threshold of 1 the status reads as set
from the clock after an entry is counted. If the first counted entry is
counted in clock n and the timer sets the status, it reads as set from clock
n + ``IRQ_TIMER`` + 1.

Reset
~~~~~

After reset both rings have head and tail 0, the completion phase is 1, and
nothing is fetched until the configuration bank has loaded its reset contents.
The ring base and size registers must be written before the first ``SQ_TAIL``
write, after which they are locked until the next reset.
