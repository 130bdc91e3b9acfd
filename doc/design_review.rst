======================
Spica-EP design review
======================

1 Review of the architecture
============================

The architecture was reviewed before any design work by reviewers who had only
the requirements and the architecture. Each finding below is a case they
worked through to a fault, with the fix that the design carries and the test
or run that covers it. A make target names each test, and a name in
parentheses is the run inside it. Each finding also names the top-level test
that covers it, with its result in the last run of this release.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A request of a fenced function already holds its counter. Setting the
       discard bit then breaks its tag, so the host fails the stream and every
       function on it. Deciding earlier misses the 8-cycle fence.
     - high
     - The discard bit is authenticated as the top bit of the AAD length, so a
       discard tag is the normal tag XOR H. The transmitter decides as the
       first beat is offered at ``m_tx``, with H delivered with each tag.
     - ``make test-gcm`` (discard tags against the tag XOR H, late
       decisions), ``make test-tx_stream`` (fence at 90% controller ready).
       ``make test-top-special`` (locked-field write and trusted write in one
       beat, with the model's fence check) and ``make test-top-fence-write``
       pass, and so does ``make test-top-fence-error``.
   * - 2
     - DMA writes of a function wait for credits when STOP or ERROR returns it
       to CONFIG_UNLOCKED, and then leave in clear.
     - high
     - A binding starts or ends only when the function is quiescent. Each
       queue entry carries its binding and is discarded before counter
       assignment when it no longer matches.
     - ``make test-tx_stream`` (mismatch), checker assertion
       ``a_bound_encrypted``, ``make formal-bound-encrypted`` (bounded to
       depth 18). ``make test-top-fence-error`` (writes queued behind a slow
       link) and ``make test-top-fence-stop`` pass.
   * - 3
     - In the GCM unit test of the small receive build (vectors of seed 24,
       simulator seed 25), a tag came 5 cycles after the last output beat
       of its TLP, beyond the specification's 4. Back-to-back short TLPs of
       the corner phase ended in pairs, a tail and a TLP of five bytes in
       one beat, so the beat brought five GHASH blocks on top of a backlog
       of six, and the schedule at two blocks a cycle planned the last
       block one cycle late. No cut reset was near, so the bookkeeping of
       the checker and of the testbench was not the cause.
     - medium
     - The input stage refuses a beat while more than LANES + 2 blocks wait
       after the schedule's take, which is 4 instead of 6 at two lanes.
       Two blocks then wait beside a beat's own, and a beat brings at most
       six at two lanes (a tail and a short TLP with AAD and text ends a
       byte apart), so the last TLP ending in it is planned within four
       cycles. The limit stays above LANES, so the GHASH is never short of
       blocks after a refused beat and 256-byte TLPs keep 9 cycles each,
       set by their 18 blocks. The large build keeps 6, because 4 slowed
       packed 256-byte TLPs to 5.08 cycles each. There a beat of seven or
       eight blocks, two short TLPs whose AAD and text ends fall within
       about 40 bytes, can still bring a tag one cycle late, and no test
       has drawn one. Stream TLPs at the top level carry the counter and
       the tag between GCM bytes and bring at most five blocks a beat,
       which both limits cover.
     - ``make test-gcm``, with the run ``test-gcm-rx_small-seed25`` added
       (failed before the change and passes after it).
