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
     - A clear DMA read is outstanding when the function is locked and
       started. The host answers it with a clear completion of its choosing.
     - high
     - LOCK waits for quiescence, and the binding takes effect only when LOCK
       completes. Completions to a locked function are accepted only on its
       stream.
     - ``make test-cfg_tdi`` (LOCK held by each busy vector),
       ``make test-rx_router`` (completion protection),
       ``make test-top-lock-drain`` and ``make test-top-lock-wait`` pass.
   * - 4
     - The rows of an unloaded, zeroized or loading key are known, so an
       attacker can forge a tag for a TLP that names it.
     - high
     - Each key has a valid bit, cleared when a load or zeroization starts and
       set when its last row is written. A TLP naming an invalid key fails the
       stream. Key writes are refused during zeroization.
     - ``make test-key_store``, ``make test-rx_stream`` (errors: unloaded
       key), ``make test-tx_stream`` (keyinvalid). ``make test-top-forge``
       (TLP naming an unloaded key set) and ``make test-top-review``
       (ZEROIZE under stream traffic) pass.
   * - 5
     - A forged completion on another stream lands on rows that already
       verified, or a late completion lands in a reused tag.
     - high
     - A tag records its stream and claims rows at routing. A completion to
       claimed rows or on another stream is dropped. A failing completion
       fails its read. A timed-out tag stays orphaned for one more period.
     - ``make test-dma`` (forged completions, completion after a timeout,
       split off the 64-byte boundary), ``make test-rx_router`` (claimed
       rows). ``make test-top-forge``, ``make test-top-tag-fail``,
       ``make test-top-fence-tag-fail``, ``make test-top-flr-reassign``
       (completions of the old tenant after the reassignment) and
       ``make test-top-cpl-split`` (reads split on and off the 64-byte
       boundary) pass.
   * - 6
     - A VF is in RUN when the host sets Initiate FLR in the unlocked PF, which
       resets the SR-IOV fields that govern the VF.
     - high
     - An event that resets the PF's SR-IOV fields first sends every locked VF
       to ERROR.
     - ``make test-cfg_tdi`` (PF FLR with a locked VF),
       ``make formal-locked-field``. ``make test-top-review`` passes.
       ``make test-top-fence-pf-reset`` (PF FLR, VF Enable clear and
       ``link_reset`` with VFs running) passes, as does
       ``make test-top-fence-vf-disable``, which runs the VF Enable clear and
       ``link_reset`` steps alone.
   * - 7
     - A function goes to ERROR with completions and MRds queued. Dropping the
       completions times out the host, and dropped MRds never retire.
     - high
     - The fence discards requests only. Completions still leave, MMIO read
       data after the fence becomes a completer abort, and every dropped or
       discarded MRd reports its tag.
     - ``make test-tx_stream`` (fence, tag reports), ``make test-dma``
       (tag drop, fence with reads held), ``make test-mmio`` (fence).
       ``make test-top-fence-flr-error``, ``make test-top-fence-write``,
       ``make test-top-fence-error``, ``make test-top-fence-flr`` and
       ``make test-top-fence-teardown`` pass.
   * - 8
     - A one-port transmit queue needs 8 accesses per 5 cycles at full rate,
       so 37.5% of transmit beats are idle.
     - high
     - Queues with payload are two one-port banks by row parity.
     - ``make test-tx_stream`` (perf: 0 idle beats in 100,000 over 20,000
       256-byte writes, with a behavioural GCM). ``make test-top-perf-posted``
       (m_tx, 0 of 100,000 transmit beats idle) passes its transmit half.
   * - 9
     - Posted writes from the host at full rate drain through the 64-bit MMIO
       master at 8 bytes per cycle, so at least 84% of receive beats are
       idle.
     - high
     - None within the requirements, because the port width is theirs. The
       miss is listed as a known issue.
     - ``make test-top-perf-posted`` (s_rx, 85.49% of receive beats idle)
       fails, as the failing-test list gives.
       ``make test-top-perf-cpl`` (completions, 0 of 100,000 receive beats
       idle) passes.
   * - 10
     - Fixed bank alternation in the completion buffer delays release past 24
       cycles and cannot absorb back-to-back 64-byte completions.
     - high
     - Four banks by row modulo 4, writer first, reader on any free bank, and
       a bypass of the row written in the previous cycle.
     - ``make test-dma`` (interleaved 64-byte completions, one row a cycle;
       release share 4 cycles). ``make test-top-perf-cpl`` passes.
       ``make test-top-rx-latency`` fails on completions (26 cycles against
       24), as the failing-test list gives.
   * - 11
     - BAR decode, bound check, state select and forwarding do not fit one
       cycle.
     - medium
     - Routing takes two cycles, the write filter in the first.
     - ``make synth`` (router estimate +243 ps at 2,083 ps),
       ``make test-rx_router`` (locked-field write and stream write to one
       function in one beat). ``make test-top-lock-beat`` and
       ``make test-top-special`` pass.

2 Second review of the plan
===========================

A second reading of the plan and the requirements found the cases below. Each
held for the plan, and the design carries the fix.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Requests of a function still in the receive buffers or unfinished on
       AXI do not count against quiescence, so clear writes reach a function
       after LOCK, or an old tenant's writes land after UNLOCK.
     - high
     - Quiescence also needs no request of the function in the router, the
       receive engine or its buffers, and no unfinished AXI transaction. New
       requests are refused while a command waits, and fenced entries are
       purged before the scrub.
     - ``make test-cfg_tdi`` (LOCK held by rx_busy and mmio_busy),
       ``make test-mmio`` (fence purge). ``make test-top-review`` (writes
       buffered behind a slow target) and ``make test-top-lock-wait`` (LOCK,
       STOP and UNLOCK waiting, with requests in both directions) pass.
   * - 2
     - Zeroizing a key under a TLP in the AES pipeline lets later stages run
       with zero round keys, which exposes the key.
     - high
     - The valid bit is cleared first and sampled as a TLP enters the GCM
       datapath. Rows are rewritten in a wave behind every earlier TLP.
     - ``make test-key_store`` (zero waves under a reading message, checker
       rules on reads and waves). ``make test-top-review`` (ZEROIZE under
       stream traffic) passes.
   * - 3
     - A host write to a PF SR-IOV field with a VF in RUN left open which
       functions go to ERROR.
     - high
     - Every locked VF goes to ERROR, all fences in one cycle. The PF changes
       state only if it is locked itself.
     - ``make test-cfg_tdi`` (SR-IOV write with two locked VFs).
       ``make test-top-review`` and ``make test-top-fence-vf-disable`` (VF
       Enable clear with two VFs running) pass.
   * - 4
     - After a stream is torn down, a function in ERROR cannot send its queued
       completions, which either block the queue or leave in clear with data.
     - high
     - Queued completions of such a function leave as data-free completer
       aborts in clear and its requests are discarded. The binding ends, while
       ERROR and the fence stay.
     - ``make test-tx_stream`` (mismatch), ``make test-cfg_tdi``
       (STREAM_OFF with functions in ERROR). ``make test-top-review`` and
       ``make test-top-fence-teardown`` pass.
   * - 5
     - A filter that ignores the write data cannot tell a rewrite of an
       unchanged register from a change, nor Initiate FLR written 0 from 1.
     - medium
     - The filter uses the write data, which is in clear because
       configuration requests are never on a stream.
     - ``make test-cfg_tdi`` (55 filter cases). ``make test-top-review``
       passes.
   * - 6
     - DMA read data can overtake an earlier posted host write to the
       accelerator, which breaks producer-consumer ordering.
     - high
     - Each completion records the posted writes received before it, and its
       data is released only after their B responses.
     - ``make test-dma`` (posted ordering), ``make test-rx_stream`` (slow),
       ``make test-mmio`` (order). ``make test-top-review`` passes.
   * - 7
     - A completion whose tag failed gave its bytes back to the tag, though
       no completion brings them again. A read whose last completion failed,
       as a completion of a fenced function sent as a discard TLP does, kept
       its tag for a completion timeout and its hold, and an UNLOCK after the
       fence waited that long for quiescence.
     - medium
     - A failing verdict keeps its bytes counted. A failed read keeps its tag
       until its last expected byte arrives, counting the completions dropped
       after the failure and the bytes of a poisoned or boundary-breaking
       completion (specification section 8.2).
     - ``make test-dma`` (failed last verdict: function idle 16 cycles after
       the last completion, split off the 64-byte boundary and poisoned
       completion with the rest of the read sent). In
       ``make test-top-random-events``, which still fails for the transmit
       fence, every UNLOCK after the 13 stream failures of its seed ends
       within the command's poll limit.

3 Protocol models
=================

Two protocol models run under ``make model``. The first covers the life cycle
of two functions with two streams and two read tags (firmware commands, locked
field writes, function-level resets, DMA reads, late and forged completions,
stream failures and the scrub handshake). The second covers the receive
counter check and tag verdict cycle by cycle, for one sub-stream with two key
sets and counters from 0 to 2, with replayed and forged TLPs and key-set
switches. It leaves out the other sub-streams, because the bypass acts only
within one sub-stream and key set, and the key load, because the teardown rule
reloads every counter at once.

The findings of the models are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - An FLR of a function already in ERROR lowers its fence, so a later
       UNLOCK waits forever for a scrub that is never requested.
     - high
     - Initiate FLR written 1 to a function in ERROR resets its registers and
       leaves ERROR, the fence and the binding in place.
     - ``make model`` (life cycle). ``make test-top-fence-flr-error`` runs
       the case at the top level under traffic and passes.
   * - 2
     - Without the bypass from the counter check to the lookup, a TLP and its
       replay in the next cycle are both accepted.
     - high
     - The counter check forwards its new value to a TLP of the same
       sub-stream and key set looked up in the same cycle.
     - ``make model`` (counter, also run with the bypass removed).
       Case rx_counter_replay_back_to_back is not yet run at the top level.

The life cycle model also settled that a waiting LOCK ends with BAD_STATE when
its function starts a function-level reset, and the counter model that the
expected counter advances before the tag verdict.

4 Proofs
========

The proofs of ``make formal`` found the faults below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - After a reset, a function is locked before any configuration write,
       and the first write then captures a new bus number while it is locked.
     - high
     - The bus value after a reset counts as captured.
     - ``make formal-locked-field`` (proved), ``make test-cfg_tdi``
       (bus after link reset).
   * - 2
     - A VF is locked while a PF function-level reset waits, and the reset
       then changes the VF's fields in RUN.
     - high
     - LOCK of a VF is refused while a PF reset is pending, and locked VFs go
       to ERROR when a PF reset or a VF Enable clear takes effect.
     - ``make formal-locked-field`` (proved), ``make test-cfg_tdi``
       (PF reset and lock).
   * - 3
     - A configuration write decided before a LOCK is applied after it and
       changes a locked field.
     - high
     - The lock state decides again when the write is applied.
     - ``make formal-locked-field`` (proved), ``make test-cfg_tdi``
       (stale decision).
   * - 4
     - A completion for a tag whose MRd still waits in the transmit queue
       fails and retires the tag, and the MRd later leaves with a free tag.
     - high
     - A tag takes completions only after its MRd has left, and retires only
       then. A drop report for an earlier use of a tag is ignored.
     - ``make formal-tag-retire`` (proved), ``make test-dma`` (completion
       before the MRd is sent, stale drop report).
   * - 5
     - A second verdict for a failed completion seemed to release it. The
       cause was the proof's free-data model of the verdict RAM, not the
       design.
     - none
     - The proof reads the array model of the RAM. A checker now requires one
       verdict per completion, in order.
     - ``make formal-tag-fail`` (bounded to depth 12), ``make test-rx_stream``
       (cplfail).
   * - 6
     - A sub-stream whose counter starts at all ones seemed to send that
       counter twice.
     - none
     - None in the design. The property counted a TLP whose counter was
       assigned under the previous key load, and that left after the reload,
       as a repeat. It now takes each pair where its counter is assigned.
     - ``make formal-counter-once`` (proved by induction), ``make test-tx_stream``
       (exhaust_b2b).

5 Synthesis and timing review
=============================

A synthesis run of every unit at 2,083 ps and a reading of the RTL found the
cases below. Figures are layout estimates at the slow corner from
``make synth``.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - The receive expected-counter table held 8,192 bits of flops, over the
       4,096-bit limit of synthesis, so neither the receive engine nor the
       top could be synthesized.
     - high
     - Both counter tables sit in a 1R1W register file behind
       ``spk_ram_1r1w``, with a bypass for back-to-back TLPs of one
       sub-stream, and the key-load counter start shares the write port.
     - ``make synth-spk_rx_stream``, ``make synth-spk_tx_stream`` (both
       complete), ``make test-rx_stream``, ``make test-tx_stream``.
   * - 2
     - The GCM input stage missed 2,083 ps by 256 ps, and several units met
       it by less than 20 ps, which leaves placement no room.
     - high
     - The input stage and counter issue of the GCM datapath, the router's
       VF window, the parser's size decode, the interface command select, the
       key load's hash round and the transmit FIFO bypass were restructured.
       The GCM datapath still misses by 42 ps and several units have less
       than the 100 ps margin, as the README lists.
     - ``make synth``, ``make test-gcm`` (throughput kept).
   * - 3
     - Receive release took 25 to 27 cycles against the limit of 24.
     - high
     - The GCM descriptor and the first round-key reads are issued from the
       parser's beat while the router works, and the checks finish in
       parallel and cancel the message. Posted writes now take 23 or 24
       cycles. Completions took 26 to 28 cycles until the change of
       finding 7.
     - ``make test-top-rx-latency``, ``make test-top-rx-latency-small``.
   * - 4
     - The receive engine split a beat into two cycles whenever a TLP tail
       and the next head met in it, so any odd frame cost a link cycle.
     - medium
     - A tail and a head that fills no row share one GCM beat, and the posted
       buffer is two banks by row parity. Beats where two TLPs end or a frame
       is cut still split.
     - ``make test-rx_stream-rate`` passes since the change of finding 7.
   * - 5
     - Synthesis warned of reads past the end of a vector, a function reading
       module nets and a case decided by an unknown value, where simulation
       and the netlist can differ.
     - medium
     - Each place was rewritten, and ``make elab`` now fails on these
       warning classes.
     - ``make elab``.
   * - 6
     - The receive beat decode used 32-bit integer arithmetic per DW with
       negative bases, which is hard to review and gives wide adders.
     - low
     - The decode uses sized positions, a header record function and
       per-context lane runs.
     - ``make test-rx_stream``.
   * - 7
     - The completion buffer took one row write per cycle, so a completion
       whose last beat ended past a row boundary cost the next link beat,
       and a completion head that filled its first row beside a tail split
       its beat. Full-rate receive with two starts per beat refused beats in
       both builds.
     - medium
     - The completion buffer takes two writes per cycle in different banks.
       Both rows of a last beat are written in one cycle, a head row filled
       beside a tail is held for one beat and written with the next row of
       its completion, and the end record of a completion no longer waits a
       cycle for its second row (specification section 12.4).
     - ``make test-rx_stream-rate`` (large and small, posted writes and
       completions of every size, and 256-byte completions, with no beat
       refused) and ``make test-rx_stream`` pass. The top-perf-cpl case (0
       of 100,000 receive beats idle) and the top-perf-mixed case (none
       refused) pass in the event simulator.
   * - 8
     - The worst path of the receive stream engine ran from the tag queue
       count through the 128-bit tag mux and compare into the 32-bit discard
       counter, 232 ps short of the clock before repair.
     - medium
     - Both tags are compared and the queue state picks the result, and the
       discard counter takes its increment a cycle after the verdict. The
       verdict and ``cv_*`` keep their cycles.
     - ``make synth-spk_rx_stream`` (worst path now the open tag capture of
       the beat decode, 173 ps short before repair, layout estimate +2 ps),
       ``make test-rx_stream``.
   * - 9
     - The MSI-X pending pick searched all 536 entries with the PF first. It
       was the worst path of spk_top, and a steady load of PF interrupts kept
       the high VFs from sending at all.
     - high
     - The pick is two-level round robin, function then vector, with the
       function registered between the levels and one message per cycle.
       Specification section 13.2 gives the bound of FUNC_N - 1 messages.
       A new request sets its pending bit one cycle after it is taken, and
       the PBA read and later requests see the held bit in that cycle.
     - ``make test-msix-err`` (fair), ``make test-top-msix-fair``.
   * - 10
     - Completions were released 26 cycles after their last beat in the
       large build and 26 to 28 in the small build, against 24, because the
       DMA release read row 0 of a read only after its tag showed ready, four
       cycles after the last verdict.
     - high
     - Row 0 of the oldest waiting read of each AXI ID is copied into a stage
       RAM from the completion buffer write that brings it, or read ahead in
       an idle buffer cycle. The last verdict of such a read puts the row at
       the head of the R FIFO, and the first R beat leaves in the next cycle
       (specification section 12.1).
     - ``make test-dma`` (release latency, 16 reads each released in the
       cycle after its verdict), ``make test-top-rx-latency`` (completions
       of 64 to 256 bytes in 23 cycles).
   * - 11
     - A W beat waiting on ``m_mmio`` with ``m_mmio_wready`` low changed its
       strobe when ``link_reset`` rose or its function was fenced, which AXI
       forbids.
     - medium
     - The waiting beat keeps its data, strobe and last flag until it is
       taken. Later beats of a fenced function carry a zero strobe
       (specification section 6.3).
     - ``make test-mmio`` (fence cases), the checker assertion ``a_w_hold``
       in every top-level test, ``make test-top-random-events``.
   * - 12
     - The key load's round key schedule ran an S-box lookup and the word
       XORs in one cycle, and the first cycle of its hash key round held a
       whole S-box lookup. spk_key_store met 2,083 ps by 8 ps in the layout
       estimate.
     - medium
     - The S-box word of the round key is registered in the first cycle of
       its round. The hash key round registers the high nibble and the
       decoded low nibble of each byte in the first cycle and finishes the
       lookup in the second. A load keeps its cycle count. The estimate is
       +72 ps, still under the 100 ps margin.
     - ``make test-key_store``, ``make synth-spk_key_store``,
       ``make test-top-stream``.
   * - 13
     - A beat in which two TLPs ended took two cycles, because the verdict
       queue took one end record per GCM beat. Mixed receive traffic at full
       rate with two starts per beat had 280 of 2,862 beats refused within
       the credits, most where a completion without data, a read request or a
       short write in the clear started and ended in segment 1 beside the end
       of another TLP.
     - medium
     - A verdict entry carries a second end record for a clear TLP without a
       prefix that ends in segment 1, and both take their verdict in one
       cycle. The posted and non-posted buffers take two entries per cycle,
       posted rows leave in order two per cycle with one carry register, and
       a second completion verdict waits in a queue of TAG_N/2 + 4 entries
       (specification section 12.4). A second TLP with a prefix or
       completion data still splits its beat.
     - ``make test-rx_stream`` (mixed, errors and malformed cases with two
       ends per beat and a carried posted row),
       ``make test-rx_stream-rate`` and ``make formal-tag-fail`` pass, with
       the checker assertions ``a_posted_carry`` and ``a_second_record``.
       ``make test-top-rx-mixed`` now refuses 42 of 2,652 beats, each a beat
       with two completion starts that the router takes in two cycles, and
       stays a known failure. ``make test-top-perf-mixed``,
       ``make test-top-perf-cpl``, ``make test-top-stream``,
       ``make test-top-rx-latency`` (at most 24 cycles) and
       ``make test-top-rx-latency-small`` (23 cycles) pass.
   * - 14
     - The transmit stream engine met 2,083 ps by 49 ps. The packer added
       each TLP's header, payload and tag lengths and compared the end with
       the beat count before it enabled its 512-bit registers, and the
       arbiter added a TLP's data credits to the consumed count only after
       the grant.
     - medium
     - The stream stage works out each TLP's layout for its clear and stream
       forms, and the packer keeps the end of a continuing TLP in registers.
       The arbiter forms the consumed counts with and without the grant
       while the grant is decided, and takes credit returns from a register.
     - ``make synth-spk_tx_stream`` (114 ps to spare, latest path from the
       descriptor bank select to the packer's beat register),
       ``make test-tx_stream``.
   * - 15
     - spk_top of the large build had -162 ps at 2,083 ps against the 100 ps
       placement margin. Its worst path ran from the read pointer of the
       completion verdict queue through the read of the queue's array and
       the output select to the DMA unit's release count, in one cycle
       across the two units. The top had +78 ps before the queue was added.
     - medium
     - The queue keeps its head and its empty flag in registers that are
       loaded one cycle ahead, with the entries written in that cycle
       forwarded, so ``cv_*`` are selected between registers (specification
       section 12.4). No cycle is added on the release path.
     - ``make synth-top`` (+75 ps, no path from the queue among the ends
       below the margin, latest path now in the receive GCM's issue count),
       ``make test-rx_stream``, ``make formal-tag-fail``,
       ``make test-top-rx-latency`` (at most 24 cycles) and
       ``make test-top-rx-latency-small``.
   * - 16
     - spk_top of the large build had +52 ps at 2,083 ps against the 100 ps
       placement margin. Its worst path ran from the bypass select of the
       transmit output queue through the fence of the head's function, the
       discard decision and the XOR of H into the tag to ``m_tx_data``, and
       the layout estimate adds the 290 ps clock tree to a path that ends at
       a port.
     - medium
     - The output stage keeps the start, request and stream flags and the
       decoded function of the queue's head in registers beside the queue.
       They are loaded from the same pointers as the queue, with the rows for
       a held and a taken head decoded before the pop is known, so the fence
       decision starts from registers. The decision is taken in the same
       cycle as before and nothing changes at the ports.
     - ``make synth-top`` (+155 ps, latest path in the transmit GCM's GHASH
       sum), ``make synth-spk_tx_stream`` (+171 ps), ``make test-tx_stream``
       with the checker assertion ``a_head_copy``, ``make test-top-fence-write``,
       ``make test-top-lock-beat``, ``make test-top-keyset-beat``,
       ``make test-top-tx-two-starts``, ``make test-top-stream``,
       ``make test-top-random``, ``make test-top-random-small`` and
       ``make test-top-review``.
   * - 17
     - On the final RTL, with AER events of a VF that does not exist moved to
       the PF, spk_top fell to +56 ps. Its latest path ran from the
       ``tx_fc_cpld_limit`` port through the credit gap, the grant and the
       queue pop to the completion header RAM's read register, and the
       layout estimate adds the clock tree to a path that starts at a port.
     - medium
     - The transmit arbiter registers the six credit limits and decides on
       the value of the previous cycle (specification section 2.5). A limit
       only grows, so a late limit never overspends, and the registers hold
       zero through a reset, so nothing is granted in the first cycle after
       it.
     - ``make synth-top`` (+122 ps, latest path in the receive GCM's GHASH
       sum), ``make synth-spk_tx_stream`` (+167 ps), ``make test-tx_stream``,
       ``make test-top-credits``, ``make test-top-credit-limits``,
       ``make test-top-first-access`` and ``make test-top-perf-posted``
       (0.00% transmit idle beats).

6 Key hazards under traffic
===========================

A reading of the key paths against section 3.4 of the specification found the
cases below, where a key change under traffic corrupted a TLP or failed a
healthy stream. Each top-level test is written from section 3.4 and checked
against the reference model.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A transmit message is offered to the GCM and refused while firmware
       reloads or zeroizes its key. The key store's wave is granted in a gap
       behind the messages already inside the GCM, so it rewrites the rows
       before the waiting message reads them. The message leaves under the
       new key, or under zero rows, with a counter of the old key.
     - high
     - The transmit stage tells the key store the key of an offered message
       that waits, and the store withdraws its wave request while the wave's
       key matches. The valid bit still clears when the load or zeroization
       starts.
     - ``make test-key_store`` (hold_reload, hold_zeroize) and
       ``make test-tx_stream`` (key_reload, key_zeroize) pass, and fail when
       the store ignores the hold (``+ks_no_hold``, ``+tx_no_hold``).
       ``make test-top-key-reload`` and ``make test-top-key-zeroize``.
   * - 2
     - The transmit stage took the key set at the arbiter hand-over and the
       counter at the first offer. A TLP that waited in the stage across a
       KEYSET left under the old set, and a reload of the old set that
       firmware started at once then failed the stream with cause 5.
     - high
     - The counter is read at the hand-over for the stream's key set, and
       the TLP is offered only while that set is still current. After a
       KEYSET the stage reads the other set's counter, which costs one cycle.
       The transmit checker asserts that the first offer carries the
       stream's current set.
     - ``make test-tx_stream`` (keyset_hold) passes, and fails on the stage
       before the change. ``make test-top-keyset-hold``.
   * - 3
     - A received TLP's descriptor reads the rows when the GCM takes it, but
       the lookup sampled the valid bit only as the first beat entered the
       GCM. A load that finished in between passed a TLP that had read the
       old rows, which failed its tag and its stream.
     - high
     - The valid bit is also sampled when the GCM takes the descriptor, and
       queued in order until the lookup. The key counts as valid only if it
       was valid both times.
     - ``make test-top-rx-key-race`` and ``make test-top-rx-key-race-small``.
       No unit test reaches the case, because the key store and the receive
       engine meet only at the top level.

7 Fence and ordering review
===========================

A reading of the DMA read release against sections 8.2 and 10.1 of the
specification, and of the completion lookup against sections 8.2 and 12.4,
found the cases below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A read of two completions, the first without Relaxed Ordering and
       received after a posted write whose B response has not returned, and
       the second with Relaxed Ordering set. The second verdict cleared the
       wait that the first had set, so the read's data left on ``s_dma``
       ahead of the B response. The MRd carries no attributes, so only a
       host that sets the bit on its own completions reaches the case.
     - low
     - A verdict that need not wait leaves an earlier wait of its read and
       its epoch in place. Only the turn of that epoch clears it
       (specification section 10.1).
     - ``make test-dma`` (relaxed_after_strict, with the posted-write count
       held at 4 and both completions after the fifth write, no R beat until
       the count reaches 5). The model's host draws Relaxed Ordering for each
       completion, so the top-level tests that split reads also send a
       relaxed completion after a strict one, and the model holds the read's
       data behind the B responses that the strict one waits for
       (``make test-top-random``, ``make test-top-random-small``).
   * - 2
     - The count of claimed completions waiting for their verdicts had a
       limit of 32 in both builds, set without counting the receive path. A
       completion that fit its tag but met a full count was neither claimed
       nor counted, so a good completion would have been lost without a log
       and its read would have timed out. The count of the path gives at most
       23 claims in the large build and 25 in the small, so the limit was not
       reached, but nothing showed it.
     - low
     - The limit is that count, derived from the build (specification
       section 12.4), and the bound checker asserts that a completion that
       fits its tag never meets a full count.
     - The assertion ``a_claim_room`` in ``make test-dma`` and in every
       top-level test. ``make test-top-perf-cpl`` (completions at full rate),
       ``make test-top-cpl-split`` and ``make test-top-stream`` pass.
       ``make test-top-rx-mixed`` fails only on its listed refused beats, and
       every byte on AXI matches the model.

8 Transmit packing and fences
=============================

A reading of the transmit stage against sections 6.3 and 9.3 of the
specification, with the top-level cover points and the random test, found the
cases below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - No beat on ``m_tx`` carried two TLP starts in any test. The packer saw
       only the head of a one-port descriptor queue, so a TLP could start in
       segment 1 only behind a TLP that had started in an earlier beat.
       Back-to-back MRds of a DMA read burst and completions without data
       each took a beat of their own.
     - medium
     - The descriptor queue has two banks that take alternate TLPs, so the
       packer reads the next two descriptors at once and starts the second
       in segment 1 behind a TLP that starts and ends in segment 0, when one
       of the two reads no payload row in that beat (specification section
       9.3).
     - ``make test-tx_stream`` (second starts counted in every random run),
       cover point ``c_tx_two_starts`` in the top-level tests.
   * - 2
     - A clear MWr or MRd of an unlocked VF that passed the stream stage
       before its function-level reset fenced it was still offered at
       ``m_tx`` up to 49 cycles after the 8-cycle limit, because only
       stream requests were checked at the transmit port.
     - high
     - A clear request found fenced when its first beat reaches the head of
       the output queue is dropped there, with its credits returned and an
       MRd's tag retired (specification sections 6.3 and 9.4).
     - ``make test-top-fence-flr`` and ``make test-top-random-events``
       pass. The random test with seed 24 failed before the change on two
       clear MRds of fenced functions, offered 13 and 33 cycles after the
       limit, and a read tag reused as a result.

9 Receive defects from random and credit tests
==============================================

The random test with events, the credit limit tests of the small build and
a GCM unit test seed found the receive faults below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A ``link_reset`` that cut stream TLPs off inside the receive GCM was
       followed by a tag failure of the first stream TLP received after the
       streams were keyed again, in the random test with events and seed
       4004 (stream 1, whose functions went to ERROR and whose TLP was
       lost). The registers that place beats into the GHASH ring took the
       byte masks of a beat in the cycle of a one-cycle reset, because only
       the valid bit before them was cleared, and wrote that beat's bytes
       into the ring in the cycle after the reset. The ring is cleared only
       as blocks are hashed, so the bytes stayed until the next stream TLP
       hashed them as padding. The transmit GCM has the same registers.
     - high
     - The mask registers of both GHASH inputs, the received beat and the
       ciphertext out, are cleared by the reset like the valid bit, so a
       reset of any length leaves the ring empty. Specification section
       11.2 now gives what ``link_reset`` clears in the receive path and
       that a TLP is taken on ``s_rx`` from the first cycle after it.
     - ``make test-gcm``, where 40 one-cycle resets in each build cut TLPs
       inside the datapath at random depths and the TLPs are sent again,
       failed before the change in the small receive build (six wrong
       tags, then the checker's tag gap assertion) and in the small transmit
       build (two wrong tags), and passes in every build after it. ``make test-top-random-events-4004``,
       ``make test-top-link-reset-gcm`` and
       ``make test-top-link-reset-gcm-small`` (``link_reset`` raised while a
       stream TLP is inside the receive GCM at each depth),
       ``make test-top-link-reset-burst`` and
       ``make test-top-link-reset-burst-small`` (the same over a burst of
       seven stream TLPs on several streams), ``make test-top-random-events``.
       The small burst sweep was also run once on a copy of the RTL with the
       mask clearing taken out again, a deliberate test bug, where 6 of its
       100 rounds failed (293 failed checks).
   * - 2
     - In the small build the controller could hold at most 7 of its 8
       non-posted data credits with configuration writes (test
       top-credit-limits-small, seed 79). The router's configuration request
       queue had two entries, so the receive path held six writes and
       refused the beat after them, which the controller had already
       counted. A credit was only withheld, never lost: each returned two
       cycles after the configuration space took its request.
     - medium
     - The queue has four entries, so the small build's receive path holds
       eight configuration requests before ``s_rx_ready`` falls
       (specification section 12.4).
     - ``make test-top-credit-limits-small`` (failed before the change, also
       at the commit that added it, and passes after it, 8 of 8 held; the
       large build holds 13 of its 16), ``make test-top-np-drain`` and
       ``make test-top-np-drain-small`` (every non-posted credit back after
       20,226 non-posted TLPs against a slow MMIO target).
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

10 Completion status after a tag failure
========================================

The directed test of completion statuses off the bytes or the protection of
their read found the fault below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A CRS completion on the read's stream whose tag failed ended the
       read at the lookup, before its verdict. The host's next completion
       for that read was then logged as an unexpected completion and took
       the first error pointer and header log, where only the stream
       failure is logged. UR and CA completions on a stream ended their
       reads at the lookup in the same way.
     - medium
     - A stream completion with a status other than Successful Completion
       still fails its read at the lookup, but ends it only at a verdict
       that shows its tag verified. The tag of a read with such a
       completion in flight does not retire before that verdict
       (specification section 12.4).
     - ``make test-top-cpl-status-edge`` and
       ``make test-top-cpl-status-edge-small`` (failed before the change),
       ``make test-dma`` (the testbench gives each such completion its
       verdict some cycles after the lookup), ``make formal-tag-retire``.

11 Defects at the ports after release 1.0
=========================================

Release 1.0 was checked against the interface specification from its ports
and registers. The faults below were found, the last of them by the random
test of the whole block. Rows 6 to 8 and 11 changed the microarchitecture,
and the specification gives each new rule.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - ``s_dma_awready`` and ``s_dma_arready`` were high in every cycle of
       ``rst``, and a burst handshaken then was lost. In the first cycle of
       ``rst`` or ``link_reset`` the credit returns, ``m_mmio_awvalid``,
       ``wvalid``, ``arvalid``, ``s_dma_bvalid``, ``rvalid``,
       ``scrub_req`` and ``irq`` still showed their registers.
     - high
     - Every ready, valid and credit-return output that section 11 names is
       gated by the reset inputs of its unit. During ``link_reset`` an MMIO
       burst already offered stays until taken and no other starts.
     - ``make test-top-reset-quiet`` and ``make test-top-reset-ports`` in
       both builds, ``make test-dma``, ``make test-mmio`` (reset mode),
       ``make test-rx_stream`` (reset cases), ``make test-cfg_tdi``
   * - 2
     - A lock snapshot of a function never locked read the power-up content
       of its RAM.
     - medium
     - A flag per function, cleared by ``rst`` and set by LOCK, gates the
       read.
     - ``make test-top-snap-unlocked`` in both builds, ``make test-cfg_tdi``
   * - 3
     - After a refused KEY_CTL write, KEY_STATUS read 0x4 for one cycle, so
       a poll of bit 0 took the refused load for a finished one.
     - medium
     - The load counts as in progress until the refusal can be read.
     - ``make test-top-key-refused`` in both builds
   * - 4
     - With ``link_reset`` held past about 64 cycles the GCM never granted
       the key bank a write gap, so the zeroization stopped until the release
       and a long hold passed its bound of 4,096 cycles.
     - high
     - The grant follows ``rst`` alone, and the sweep starts once at the
       rising edge of ``link_reset``, with key loads refused for the whole
       hold.
     - ``make test-top-zeroize-hold`` in both builds (holds of 70 to 5,000
       cycles), ``make test-key_store``
   * - 5
     - The AER header log of an MMIO read ended by SLVERR or DECERR, and of
       a table access of the wrong size, held a rebuilt 3 DW header with the
       BAR0 offset as address.
     - medium
     - The received header travels with each posted and non-posted buffer
       entry to the MMIO master and the MSI-X unit, which log it.
     - ``make test-top-aer-mmio-header`` in both builds, ``make test-mmio``,
       ``make test-msix-err``, ``make test-rx_stream``
   * - 6
     - A configuration write to a function in the parser or the router's
       first stage when the quiescence count of its LOCK ended reached the
       configuration space after the snapshot and was stopped in silence.
       UNLOCK and STOP had the same window.
     - high
     - While LOCK, STOP or UNLOCK waits, the router holds the function's
       requests before the write filter once the function is quiescent, and
       quiescence is counted under that hold (specification section 6.2).
     - ``make test-top-lock-cfg-race`` in both builds, ``make test-cfg_tdi``
       (sweeps against LOCK and UNLOCK), ``make test-rx_router`` (holds),
       ``make formal-locked-field``
   * - 7
     - A stream TLP whose frame disagreed with its Length advanced the
       receive counter at its lookup, so the correct TLP that followed
       failed the stream.
     - high
     - The advance waits in a pending stage until the frame ends well
       formed, with a bypass to the next lookup, and is dropped otherwise.
     - ``make test-top-stream-frame`` in both builds, ``make test-rx_stream``
       (frame case), ``make model`` (receive counter model)
   * - 8
     - A DMA read of at most four beats was reported released when its last
       beat entered the R FIFO, so its tag retired while ``s_dma_rready``
       held its beats and its late completions were logged as unexpected.
     - medium
     - The release is reported by the R handshake of the read's last beat.
     - ``make test-top-cpl-after-end`` and ``make test-top-cpl-end-held`` in
       both builds, ``make test-dma``, ``make formal-tag-retire``
   * - 9
     - A DOE Send with DOE_RSP_LEN 0 cleared Busy without setting Interrupt
       Status, so a host waiting for the interrupt waited for ever.
     - medium
     - Every Send sets Interrupt Status.
     - ``make test-top-doe-no-response`` in both builds, ``make test-doe``
   * - 10
     - The layouts of the key store followed only the key store's own files,
       so an edit of the S-box or multiplier parts that it instantiates left
       them counted as up to date.
     - medium
     - Each layout follows the files of its elaborated hierarchy.
     - ``make -n -W rtl/spk_aes_sbox.v build/pnr/<layout>/synth/status``,
       run for each layout, remakes the synthesis of both key stores and both
       GCMs and of no unit
   * - 11
     - A function sent to ERROR with read tags orphaned raised ``scrub_req``
       only once those tags retired, because the scrub waited for the whole
       quiescence of section 6.2. The scrub then ended up to a completion
       timeout late, during the UNLOCK wait.
     - medium
     - The DMA unit reports its open AXI bursts apart from its tags, and the
       scrub counts its own settle over the purge and both AXI ports with
       the fence up (specification section 6.3). Checker assertion
       ``a_scrub_due`` bounds the request.
     - ``make test-top-scrub-orphaned`` in both builds,
       ``make test-top-random-block-small-1``, ``make test-cfg_tdi``
       (orphaned tags, STOP beside the drain), ``make test-dma``
       (``fence_ends_bursts_before_tags``)

12 Defects left by the repairs of section 11
============================================

The repairs of section 11 were checked again from the ports and registers.
The faults below remained, the last of them found by the sweep test of row 1.
Row 1 changed the microarchitecture, and specification section 6.2 gives the
new rule.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Under full completion traffic, a configuration read of a VF that LOCK
       or UNLOCK waits for, sent just after the CMD write, held the router's
       first stage, and every TLP behind it, from the VF's quiescence through
       the 3-cycle count to the end of the command. ``s_rx_ready`` was low in
       6 cycles with a beat offered (5 in the small build), against the stall
       limit of 2 cycles.
     - medium
     - Quiescence is counted without the hold. The hold starts in the cycle
       of the decision, which also needs the function quiescent in that
       cycle, and ends when the new state takes effect, 2 cycles in all. For
       LOCK the hold starts only while the configuration space is idle, and a
       snapshot that cannot be taken at once ends the hold and the attempt.
     - ``make test-top-hold-stall`` in both builds, ``make
       test-top-perf-events`` (requests of the function during each LOCK and
       UNLOCK), ``make test-cfg_tdi``, ``make formal-locked-field``
   * - 2
     - An MMIO write answered with SLVERR or DECERR logged
       PCI_ERR_UNC_COMP_ABORT with a header log of zero, because the write
       error event carried only the function.
     - low
     - The write's received header travels with its AXI write to the B
       response and through the write error queue to the event.
     - ``make test-top-aer-mmio-write`` in both builds, ``make test-mmio``
   * - 3
     - A locked-field configuration write taken while UNLOCK of its function
       waited from CONFIG_LOCKED was filtered as locked and sent the function
       to ERROR, but UNLOCK went on waiting as from ERROR and ended with OK,
       so the function returned to CONFIG_UNLOCKED with no cause, where
       section 6.4 ends the command with BAD_STATE and keeps ERROR.
     - medium
     - The command records whether UNLOCK started in ERROR, and ends STOP and
       an UNLOCK that started in CONFIG_LOCKED when the function enters
       ERROR.
     - ``make test-top-hold-sweep`` in both builds (locked-field write
       against UNLOCK from CONFIG_LOCKED), ``make test-cfg_tdi``
       (``test_aborts``)

13 Retries of the request hold
==============================

The hold of section 12 row 1 was checked against the stall target of the
requirements, summed over one command, with steady host requests of the
function and configuration traffic of other functions. Rows 1, 2 and 4
changed the microarchitecture, and specification sections 6.2, 6.4, 9.4 and
10.3 give the new rules.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Under full completion traffic, the host read a VF that LOCK waited for
       with two CfgRd0 back to back every 41 cycles. The first read of a pair
       entered the router in the cycle before the hold rose, so the VF was
       busy in the decision cycle and the attempt failed while the second
       read was held. Each failed attempt cost a refused cycle, and LOCK cost
       3 in all. With the pairs every 40 cycles every attempt failed, and LOCK
       had not ended after 4,000 cycles with 40 refused cycles (row 4 gives
       the rest of this case).
     - high
     - The hold rises only when the decision in its first cycle will be
       made. The cycle before it must have no request of the function in the
       router's first stage and none taken on ``s_msix``. A configuration
       request keeps its function busy until its completion is queued, and an
       MSI-X pending bit that can be sent counts as busy, so that neither
       makes the function busy unseen. One command then holds once, for 2
       cycles. Only an ``s_msix`` request of the function in the decision
       cycle, or a DOE interrupt of the PF, can still spoil a decision.
     - ``make test-top-hold-steady`` and ``make test-top-hold-msix`` in both
       builds, ``make test-cfg_tdi`` (late write and ``s_msix`` cases),
       assertion ``a_hold_certain``, ``make formal-locked-field``
   * - 2
     - LOCK of a quiescent VF did not end while the host read another
       function's configuration space every 4 to 6 cycles, because the hold,
       the decision and the snapshot each needed the configuration space idle
       in three cycles in a row, and each access held it for about 4 cycles.
     - high
     - LOCK decides and moves the function to CONFIG_LOCKED without waiting
       for the configuration space. Its snapshot request is raised in the
       cycle after the decision and stays up until taken, ahead of every
       configuration request not yet started, and LOCK ends when it is taken.
       Row 1 keeps a configuration write of the function busy until its
       completion is queued, so every write taken before the hold is applied
       before the state changes and is held in the snapshot.
     - ``make test-top-lock-cfg-busy`` in both builds, ``make test-cfg_tdi``
       (``engine_busy_case``), ``make formal-locked-field``
   * - 3
     - With the snapshot no longer tied to an idle configuration space, the
       locked-field proof found a LOCK of the PF decided while a
       function-level reset request of the PF, left from before an ERROR,
       still waited for the busy configuration space. The reset then cleared
       the PF's BAR while it was CONFIG_LOCKED. An Initiate FLR of the PF in
       ERROR, applied before a VF locked and reset after, cleared the VF's
       fields the same way.
     - high
     - The hold and the decision also wait while a register reset of any
       function is requested of the configuration space or pending in it.
     - ``make formal-locked-field``
   * - 4
     - With row 1's rule, one CfgRd0 of the VF kept it busy from the router's
       first stage to the last beat of its completion at ``m_tx``, 34 to 37
       cycles under full completion traffic, and a pair 39 to 42 cycles. Reads
       of the VF at a shorter period, such as the pairs every 40 cycles of
       row 1 in the large build or every 41 in the small one, left it no 4
       quiescent cycles in a row, so LOCK, STOP and UNLOCK never decided and
       had not ended after 2,000 cycles. Counting the completion of a
       configuration request in the transmit queues was needed only because
       a completion that met a change of its function's binding left as CA.
     - high
     - Configuration reads never make a function busy and are never held,
       and completions of configuration requests are not counted in the
       transmit queues, because neither depends on the interface state. A
       completion of a configuration request whose recorded binding no longer
       matches leaves clear with its data instead of as CA. A configuration
       write still counts until its completion is queued.
     - ``make test-top-hold-steady`` and ``make test-top-cfg-bind`` in both
       builds, ``make test-tx_stream``, ``make test-rx_router``,
       ``make test-cfg_tdi``, ``make formal-locked-field``
