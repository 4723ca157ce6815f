Known issues
============

Each line names a missing feature, a missed target, a failing test or a known
weakness, with its reason. Tests listed in ``dv/known_issues.txt`` run in every
``make test`` and are reported there, but do not fail it.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - item
     - reason
   * - stream build (``pnf_stream_top``)
     - Its ports and the data-request rule are specified, but the stream
       interface and the stream data path are not written yet. The ring build
       comes first.
   * - multi-plane grouping
     - The scheduler and the sequencer run a pair as two single-plane
       operations. The ``pair_*`` fields of the sequencer op are unused.
   * - coverage, formal and mutant targets in CI
     - They join CI once every unit runs at the top level. The mutant table
       and its runner exist, the coverage and formal targets do not.
   * - layout (``make pnr``)
     - Not run. It is a release step outside the per-landing CI.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - item
     - reason
   * - suspend latency bound
     - The 600-clock figure is measured on random channel-level cases, not
       proved.
   * - ring interface throughput
     - One submission burst and one completion write are in flight at a time,
       so completions are posted at one per host-memory round trip.
   * - encoder reset mid-write
     - A reset while an encoder writes parity can leave part of words 32 to 35
       of the slot written. The data mover reruns staging after a reset.
