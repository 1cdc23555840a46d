============
Known issues
============

Each entry names a feature not yet built, a missed target or a test that fails, with its reason.

.. list-table::
   :header-rows: 1

   * - Item
     - Kind
     - Reason
   * - Stream identification, stream filters and gates, flow meters
     - not built
     - the classification pipeline reserves their stages, which pass every frame unchanged
   * - Frame replication and elimination
     - not built
     - as above
   * - MAC merge sublayer
     - not built
     - the preemptable MAC of every port carries no traffic, so every frame is express
   * - Time-aware shaper, credit-based shaper, one-step transparent clock
     - not built
     - the scheduler is strict priority and correction fields pass unchanged
