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
is 16-byte aligned. The block writes each entry at the tail with ``phase`` set
to 1 in the first pass over the ring and inverted on every later pass, and with
``sq_head`` equal to ``SQ_HEAD`` when the write is issued. An entry is written
by a single-beat burst to the 32-byte aligned address that contains it, with
strobes on its 16 bytes only. ``CQ_TAIL`` advances after the write response.
Software reads entries from its head while their phase matches the current
pass, and writes the new head to ``CQ_HEAD`` to release the slots.

The ring is full when the slot after the tail is the head. The block then
waits for a ``CQ_HEAD`` write. Completed commands keep their tags meanwhile,
so intake stops once no tag is free, and nothing is lost.

A command's tag returns to the pool when the write of its completion entry has
an OKAY response. The block writes one entry at a time. The order of the
completion entries of different commands is free.

Errors
~~~~~~

An error response on a descriptor fetch sets ``GLOBAL_STATUS.SQ_ERROR``. The
descriptors before the failing one are passed on normally, the failing one and
every later one are dropped, ``SQ_HEAD`` stops at the failing descriptor, and
no further descriptor is fetched, whatever the later tail writes.

An error response on a completion write sets ``GLOBAL_STATUS.CQ_ERROR``. The
entry is not counted as written, ``CQ_TAIL`` stops, no further entry is
written and the tags of all unwritten completions stay held.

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

In clocks, let the write response of an entry be taken in clock c. The entry
is counted in clock c + 1. With a threshold of 1 the status reads as set from
clock c + 2. If that entry is the first counted one and the timer sets the
status, it reads as set from clock c + ``IRQ_TIMER`` + 2.

Reset
~~~~~

After reset both rings have head and tail 0, the completion phase is 1, and
nothing is fetched until the configuration bank has loaded its reset contents.
The ring base and size registers must be written before the first ``SQ_TAIL``
write, after which they are locked until the next reset.
