==========================
Spica-EP Verification Plan
==========================

1 Design under test
===================

Spica-EP is verified at two levels. Each of the harder units has a
testbench of its own, and the whole block (``spk_top``) runs in a top-level
testbench in both shipped builds. The top-level testbench drives models of
the PCIe controller, the host, the firmware on APB and the accelerator on the
two AXI ports. The Python reference model supplies every expected TLP,
response and register value, and computes AES-256-GCM independently of the
design. Concurrent assertions on the ports and in every unit are on in every
run, and a failed assertion fails the test.

Every test is self-checking and prints one result line of the form
``RESULT: <test> <n> passed, <m> failed``. A test passes when it reaches the
end of its sequence with no failed check, no failed assertion and no model
error. A test that exits without a result line, stops on its cycle watchdog
or crashes has failed. A check that measures a known miss of a target is
reported on a result line of its own name, apart from the other checks of
its run. Results that fail against the design as it stands are listed by
that name with a reason in the known-failures list of the testbench, and
are run and reported in every suite. An entry excuses only the result it
names, never the other results of its run, a missing result line or a
failing exit without a failing result, and an entry that excuses nothing in
a run is printed.

2 Test runs
===========

The make targets below run the checks of the plan. Each top-level test runs
with a fixed seed and a cycle watchdog of about four times its passing run.

=========================  ==================================================================
Target                     Content and result
=========================  ==================================================================
``make lint``              Verilator ``-Wall`` and slang on both builds, no warning left
``make elab``              Structural lint by synthesis, no latch, loop, undriven or multiply
                           driven net
``make test-<unit>``       Unit testbench of one unit, result line per test
``make test-top-<case>``   One top-level test in Verilator, result line
``make test``              Every unit and top-level test, with the sum of the result lines
``make formal``            The five proofs, each passing only when its task ends in PASS
``make mutants``           The 30 mutants, each applied to a copy and run against its test
``make COVERAGE=1 test``   Every test on the coverage builds
``make coverage-report``   Line, branch and cover point figures of the last coverage run
=========================  ==================================================================

3 Unit tests
============

The unit tests and what each covers are listed below. Expected values come
from the reference model or, for the GCM datapath and the key store, from an
independent implementation of AES-256-GCM.

====================  =====================================================================
Target                Unit and content
====================  =====================================================================
test-rx_parser        Receive parser, framing of one and two starts per beat, header checks
test-rx_router        Receive router, routing by ID and BAR, UR and CA, completion lookup
test-rx_stream        Receive stream engine, counters, tags, buffers and release order
test-rx_stream-rate   Receive stream engine at full rate, refused beats counted
test-tx_stream        Transmit stream engine, ordering, counters, prefix, tag and discard
test-gcm              GCM datapath, lengths from 0 to 4,096 bytes at every alignment
test-key_store        Key store, loads, zeroization and read ports
test-cfg_tdi          Configuration space, interface state machines and write filter
test-dma              DMA unit, splitting, tags, completion buffer and release
test-mmio             MMIO master, bursts, strobes, responses and fences
test-msix-err         MSI-X tables, pending bits, AER logging and messages
test-doe              DOE mailbox, host and firmware sides, abort and error cases
====================  =====================================================================

4 Top-level tests
=================

The top-level tests are grouped below by the feature they exercise. Each
name is also its make target with the prefix ``test-``. The tests that hit
each cover point are given in section 5.

=============================================  ===========================================================
Tests                                          Feature
=============================================  ===========================================================
top-enum, top-enum-sim                         Enumeration, BARs and VF Enable
top-mmio-clear, top-mmio-small                 Clear host MMIO writes and reads
top-dma-clear                                  Clear DMA writes and reads
top-stream, top-stream-small, top-stream-sim   Encrypted traffic on a stream in both directions
top-lock-drain, top-lock-wait                  LOCK and its wait for quiescence under traffic
top-quiesce-tx, top-quiesce-tx-small           LOCK, STOP and UNLOCK from CONFIG_LOCKED and from ERROR
                                               with the function's completions, interrupt and DMA
                                               TLPs held at ``m_tx``
top-forge                                      Tag failures, forged and replayed TLPs
top-reset, top-link-reset                      ``rst`` and ``link_reset`` under traffic, first access
top-link-reset-axi                             ``link_reset`` with AXI bursts open, first access
top-link-reset-gcm, top-link-reset-gcm-small   ``link_reset`` at every depth of the receive path under one
                                               stream TLP, then new keys and traffic on every stream
top-link-reset-burst                           ``link_reset`` of one and of four cycles at every depth of
                                               the receive GCM under a burst of stream TLPs on several
                                               streams, two TLPs a beat, then new keys and traffic on
                                               every stream
top-link-reset-burst-small                     The same test in the small build
top-credits                                    Transmit and receive credits exhausted and returned
top-special                                    Unsupported TLPs, bad lengths, UR and CA completions
top-counter-max, top-counter-queue             Counters at their maximum and exhausted sub-streams
top-review                                     Cases of the design review table
top-random, top-random-2                       Random traffic of every function and stream, both key
                                               sets, key loads, KEYSET, error completions, MMIO
                                               SLVERR and ``rst``, at least 10,000 TLPs on the two
                                               links together
top-random-small                               The same random test in the small build
top-random-events                              The random test with stream failures, locked-field
                                               writes, FLR and ``link_reset``
top-random-block-1 to 4                        Random test of the whole block, every event kind in one
                                               run, up to three events an epoch, at least 10,000 TLPs
                                               received on ``s_rx``. Seed 7009 of target 4 fails a stream
                                               before ``link_reset``, which must leave it not failed
top-random-block-small-1 to 4                  The same test in the small build, seed 8013 for target 4
top-key-reload, top-key-zeroize                Transmit key reload and zeroization under waiting TLPs
top-keyset-hold                                KEYSET while TLPs wait for credits
top-rx-key-race, top-rx-key-race-small         Receive key load racing the first TLPs under it
top-keyset-beat                                Key-set switch in the beat of an old-key tail
top-lock-beat                                  Locked-field write beside a trusted MMIO write
top-tag-fail                                   Tag failure on the third of four completions
top-flr-reassign                               FLR with reads outstanding, function reassigned
top-fence-write, top-fence-*                   Fences, scrub, discard and reset under traffic
top-scrub-orphaned, top-scrub-orphaned-small   Scrub of a function fenced by ERROR or a function-level
                                               reset with its reads orphaned, raised once its R beats
                                               have left and before the held completions, also with
                                               ``s_dma_rready`` or ``m_tx`` held, then UNLOCK or the
                                               reset waiting for those completions
top-cpl-split                                  Read completion boundary, the rest of a failed read and
                                               the reuse of its tag
top-cpl-status-edge                            UR, CA, CRS and poisoned completions off the bytes or the
                                               protection of their read, CRS and UR whose tag fails,
                                               with their logs, R responses and the reuse of every tag,
                                               and the lower address of the block's own UR and CA
top-cpl-status-edge-small                      The same test in the small build
top-cpl-after-end                              Completions of a read after a UR, CA, reserved or CRS
                                               status ended it, while its tag is held and after it has
                                               retired, with their logs
top-cpl-after-end-small                        The same test in the small build
top-cpl-end-held, top-cpl-end-held-small       A 4-beat read ended by UR, CA or a reserved status with
                                               ``s_dma_rready`` low, then a CplD of 64 bytes, a CA copy,
                                               the CplD of the rest and a CRS copy, for a VF unlocked
                                               and a VF in RUN
top-aer-mmio-header                            Header log of MMIO reads that end with SLVERR or DECERR
                                               and of MSI-X table accesses of the wrong size, for the PF
                                               and for a VF whose BAR0 is above 4 GiB
top-aer-mmio-header-small                      The same test in the small build
top-aer-mmio-write, top-aer-mmio-write-small   Header log of MMIO writes answered with SLVERR or DECERR,
                                               alone, among writes of other functions and failing
                                               reads, on a stream, and behind a first error, and of
                                               the CA of a read fenced on AXI
top-lock-cfg-race, top-lock-cfg-race-small     A configuration write of an error-class field against
                                               LOCK of its function, the CMD write at each offset from 2
                                               cycles after to 6 cycles before the write
top-hold-stall, top-hold-stall-small           Receive stall of a CfgRd0 of a VF taken at each cycle from
                                               the CMD write of its LOCK and UNLOCK to past their end,
                                               under stream completions in every cycle
top-hold-sweep, top-hold-sweep-small           Host requests of a VF at each offset from the CMD write of
                                               LOCK, STOP and UNLOCK under completions at full rate, the
                                               stall of ``s_rx`` against the same requests without the
                                               command, and every outcome
top-hold-msix, top-hold-msix-small             Interrupt requests of a VF on ``s_msix`` at each offset
                                               from the CMD write of LOCK, STOP and UNLOCK and in every
                                               cycle for 40 cycles, and of another VF, with the MWr of
                                               each request, the end of the command and its state, also
                                               with a CfgRd0 of the VF after each request and the stall
                                               of ``s_rx`` against the same traffic without the command
top-lock-cfg-busy, top-lock-cfg-busy-small     LOCK of a quiescent VF while other functions receive
                                               configuration requests every 2 to 12 cycles, and with an
                                               allowed CfgWr of the VF around its CMD write
top-hold-steady, top-hold-steady-small         LOCK, STOP and UNLOCK of a VF that the host reads at a
                                               steady rate, near the round trip of a read and every 4 to
                                               8 cycles, under completions at full rate, the end of each
                                               command and the stall of ``s_rx`` against the same reads
                                               without the command
top-cfg-bind, top-cfg-bind-small               Configuration reads and writes of a VF every few cycles
                                               across LOCK, UNLOCK, STOP and STREAM_OFF of its stream,
                                               with and without full traffic of another function, each
                                               request answered once with its data and protection
top-stream-frame, top-stream-frame-small       Stream writes whose frame is shorter or longer than their
                                               Length, then the next write of the sub-stream
top-rx-latency, top-rx-latency-small           Receive release latency at every payload size and start
top-rx-status                                  Completion statuses, poisoned data, clear messages and
                                               I/O requests, with their answers and logs
top-rx-kinds                                   Atomic requests, CplLk, MRdLk, a message on a stream, and
                                               the completions after a poisoned one
top-rx-mixed                                   Mixed receive traffic at full rate, two starts per beat
top-np-drain                                   Long non-posted traffic against a slow MMIO target, every
                                               non-posted credit back at the end
top-perf-*                                     Throughput and latency targets
top-msix, top-msix-small, top-msix-burst       MSI-X table, PBA, masking and messages
top-aer, top-aer-timeout                       AER logging, messages and completion timeout
top-doe, top-doe-small                         DOE mailbox through configuration space and APB
top-first-access, top-first-access-small       First access after each reset, ``link_reset`` in TLPs
top-credit-limits, top-credit-limits-small     Credits held at their limits in both directions
top-mmio-errors, top-mmio-error-tail           SLVERR and DECERR read responses on ``m_mmio``
top-firmware, top-cmd-nop                      Command errors, refused key loads, ``irq``, DOE status
top-dma-longest, top-dma-longest-small         Longest DMA bursts under the 4 KiB rule of AXI
top-msix-fair                                  MSI-X pick between the PF and VF 63
top-reset-quiet, top-reset-quiet-small         Outputs in every cycle of a five-cycle power-up ``rst`` and
                                               of a four-cycle one, requests offered during and after it
top-reset-ports, top-reset-ports-small         Outputs in every cycle of twelve ``rst`` and ``link_reset``
                                               events under traffic, with a W beat held at ``m_mmio``
top-zeroize-hold, top-zeroize-hold-small       Zeroization while ``link_reset`` is held for 70 to 5,000
                                               cycles, then new keys and stream traffic
top-snap-unlocked, top-snap-unlocked-small     Lock snapshots of functions never locked after ``rst`` over
                                               random RAM content, after LOCK and across ``link_reset``
top-key-refused, top-key-refused-small         KEY_STATUS and STATUS polled back to back after a refused
                                               KEY_CTL write
top-doe-no-response                            DOE Send with DOE_RSP_LEN 0, Interrupt Status and the PF
                                               vector 0 message
top-doe-no-response-small                      The same test in the small build
=============================================  ===========================================================

The special cases of the requirements are each reached by a directed test
and seen by the cover points listed below.

=====================================================  ==============================  ==========================
Special case                                           Cover points                    Test
=====================================================  ==============================  ==========================
Key-set switch in a beat that carries the tail of a    c_tx_keyset_switch_beat,        top-keyset-beat
TLP under the old key                                  c_rx_keyset_switch_beat
Locked-field write and trusted MMIO write to one       c_rx_cfgwr_beside_stream_mwr    top-lock-beat
function in the same beat
Tag failure on the third completion of a               c_stream_fail_tag               top-tag-fail
four-completion read
Counter at its maximum                                 c_rx_counter_max,               top-counter-max
                                                       c_tx_counter_max
FLR with reads outstanding, completions after the      c_rx_flr_vf, c_error_flr        top-flr-reassign
function is reassigned
=====================================================  ==============================  ==========================

The host model sets Relaxed Ordering on half of the completions that answer
a DMA read and ID-based Ordering on a quarter, drawn for each completion, so
the completions of one read mix them. The model holds the data of a read
behind every posted write received before one of its completions without
Relaxed Ordering, and ID-based Ordering does not lift that wait. Each test
prints how many reads had a relaxed completion after a strict one and how
many left on ``s_dma`` ahead of the B response of such a posted write.

When LOCK, STOP or UNLOCK is written, the model lists the TLPs of its
function that were requested before. These are the MWrs of DMA writes whose
last W beat was taken, MRds not yet sent, completions of host memory requests
whose last beat was taken, and interrupt MWrs that the MSI-X unit decided to
send. Each must leave ``m_tx`` by the cycle in which a CMD_STATUS read first
shows the command ended, and a fenced one not sent by then must never leave.
Completions of configuration requests are not listed, because they never
make their function busy. Here, as in the specification, a configuration
request is a clear CfgRd0 or CfgWr0 that the configuration space serves,
and the UR of one that carries a stream prefix is listed. Each test prints how many waits were checked and
how many TLPs they owed.

A completion of a configuration request carries its data and status whatever
happens to the binding of its function, and is never a CA completion. It
leaves under the binding that the model had when the request was decided.
When that binding changes afterwards, or a command that changes it is
running as the request is decided or as the completion leaves (LOCK, STOP
or UNLOCK waiting, STREAM_OFF until CMD_STATUS shows its end), the
completion may also leave clear. A configuration read may in that case also
leave under the new binding, because the model cannot tell whether the
configuration space served it before or after the change.

A request of a function that arrives between the CMD write of its LOCK,
STOP or UNLOCK and the end of that command may be taken before the router
holds the function's requests or be held and decided under the state the
command leaves (specification section 6.2). The model decides such a
request both ways and takes the outcome from what is seen first: the
completion, clear or on the stream, with its status and data, the transfer
at ``m_mmio``, a later request that overtakes it, or the status that the
command ends with. A held request also holds every later one of the
function, and everything that follows is then checked exactly against the
chosen outcome. Requests whose two outcomes cannot be told apart at the
ports keep the outcome decided on arrival, and the release latency of
requests received in such a window is not checked.

A configuration read that the configuration space serves is never held,
so it never decides the outcome of the command itself. It queues behind a held request, though, and is served after
it. The model therefore computes the read's data once as decided and once
for each way in which the undecided requests ahead of it may have been held,
and for a read that arrives while the command waits also as served after
the command's end. The completion must match one of them. When only the
data of one way matches, the model settles the requests ahead of the read
that way, so a DEVCTL read after a racing write shows whether the write was
held.

A transmitted TLP whose last beat is taken at the edge at which the
testbench raises ``link_reset`` is checked against the key sets from before
the reset. From the next edge on, a stream TLP that opens under a key loaded
before the reset is an error, because the reset zeroizes every key and
discards the transmit queues.

The reset and status tests are shaped by the rules below. The reset
monitor samples the outputs at each rising edge before the design's
registers update, so it sees each output as it stood late in the cycle that
ends at that edge. The first cycle of a reset is the one in which the reset
is driven and not yet sampled, and a registered output that falls only at
the edge that samples the reset fails it.

- top-reset-quiet holds ``rst`` for five cycles from power-up, leaves the
  block idle for 50 cycles and holds it again for four. In every cycle of
  ``rst`` every ready and valid output, every credit return, ``scrub_req`` and
  ``irq`` must be low and no transfer that the testbench offers may be taken.
  A TLP, a DMA read and write and an interrupt request are offered in the
  third cycle of the second reset and flushed at the fourth, and another set
  with an APB read is offered in the first cycle after it and must be served.
- top-reset-ports runs clear and stream traffic in both directions, holds
  ``m_mmio_wready`` low until a W beat waits, and raises ``rst`` or
  ``link_reset`` for one to six cycles, alternating between them, twelve
  times in all. During ``link_reset`` ``s_rx_ready``, ``m_tx_valid``,
  ``s_msix_ready`` and the credit returns must be low, no new AW or AR may be
  offered on ``m_mmio``, and a W beat held at its first cycle must stay
  offered unchanged. Requests are offered in the first cycle after each reset
  of two cycles or more and must be served.
- top-zeroize-hold loads the keys of one stream and holds ``link_reset`` for
  70, 200, 1,000 and 5,000 cycles, reading STATUS back to back from its first
  cycle. The last read that shows the zeroization must be within 4,096 cycles
  of the start of ``link_reset``, KEY_STATUS bit 2 must then read clear and
  IRQ_STATUS bits 6 and 7 set. Keys are then loaded and stream traffic
  checked against the model.
- top-snap-unlocked reads the eight snapshot words of functions 0, 1,
  FUNC_N/2 and FUNC_N-1 after ``rst`` over random RAM content, and each must
  read zero. The functions are then bound and locked, and each word must
  match the value built from the model's registers at LOCK, again after a
  ``link_reset``. Functions never locked read zero throughout, and every
  word reads zero after a second ``rst``.
- top-key-refused writes KEY_CTL 0x100 in cycle 0, 3 and 40 of
  ``link_reset``, and 4 and 60 cycles after a ZEROIZE ends, each after an
  accepted load. The next APB access begins its setup phase two cycles after
  the write's access phase. When polled back to back, KEY_STATUS must show a
  load in progress until it shows the refusal. When STATUS bit 1 is polled
  instead, the KEY_STATUS read after it first reads clear must show the
  refusal. A write under ``link_reset`` must be refused.
- top-doe-no-response enables PF vector 0 and the DOE interrupt, sends a
  3 DW object and has firmware send it back with DOE_RSP_LEN 0, twice. Busy
  clearing must set Interrupt Status and send one MSI-X message each time,
  and an exchange with a response must then send one more.

The receive sweeps and the full-rate test are shaped by the rules below.

- top-rx-latency sends stream posted writes of every size from 4 to 256
  bytes in steps of 4 and stream MMIO reads of 4 to 256 bytes, at both DW
  offsets of an 8-byte MMIO word and starting in each segment of a beat, one
  at a time on an idle path. A DMA read is whole beats and its completions
  split only at 64-byte boundaries, so each read is answered with one
  completion of one to four beats (eight in the small build), at every beat
  offset of a 256-byte window and in each segment. Every case is held to the
  release limit in both builds, which is stricter than the shortest stream
  TLP that the limit is defined on, and the worst release is printed with its
  kind, size and start.
- top-cpl-split sends the rest of every read that a completion broke off the
  64-byte boundary. The rest is dropped without a log, the read ends with
  SLVERR, and afterwards TAG_N reads held without completions must take every
  tag, those of the failed reads included.
- top-cpl-after-end ends each read with an error status while the testbench
  holds ``s_dma_rready`` low, so the tag of the read cannot retire. It then
  sends the host's first completion of the read, copies with other statuses,
  poisoned or off the bytes, and the rest of the host's completions. The AER
  registers, PCI_STATUS and PCI_EXP_DEVSTA of the function are read and
  cleared after the ending completion and again after the late ones, with
  ``s_dma_rready`` still low, and the model must still count the tag
  outstanding. Once the SLVERR beats have left, completions with the same
  tag are sent one at a time and each must log an unexpected completion.
- top-cpl-end-held reads four beats (256 bytes, or 128 in the small build)
  in one MRd with ``s_dma_rready`` low and ends the read with a completion
  without data whose byte count is that of the whole read. 100 cycles later
  it sends a Successful Completion of 64 bytes, a CA copy, the completion of
  the remaining bytes and a CRS copy. The function's AER status must stay
  clear while the SLVERR beats are held, and the tag must retire once they
  have left.
- top-aer-mmio-header reads one DW at BAR0 offset 0x6038 of the PF (3 DW
  header) and of VF 1 (4 DW header, VF BAR0 at 0x40_0000_0000), and answers
  the read with SLVERR or DECERR, then an error on the second block of a
  longer read. It also reads and writes the MSI-X table with 2 and 3 DW
  requests that the table does not serve. Each header log must hold the
  request's own header, with DW 3 zero for a 3 DW header.
- top-aer-mmio-write answers a clear MWr of 4 DW at BAR0 offset 0x6040 of
  the PF and of VF 1 (VF BAR0 at 0x40_0000_0000) with SLVERR and then with
  DECERR. The host writes with requester ID 0x0008, so the header logs must
  read 40000004 000800FF 80006040 00000000 and 60000004 000800FF 00000040
  00006040. Nine writes of six functions, 4 to 128 bytes long and one without
  an enabled byte, then wait 20 to 60 cycles for their B responses while two
  MMIO reads end with SLVERR, and each function must log the header of its
  own first error. A stream write of VF 2 in RUN logs its header without the
  prefix. A write error behind a first error that was read back sets
  COMP_ABORT and leaves the pointer and header log unchanged. A read of VF 5
  answered after 300 cycles, while an Initiate FLR fences the VF, must end
  with one CA completion that logs the read's header as sent. The model must
  settle the first error of every function whose order is known, so a model
  that accepts any header fails the test.
- top-lock-cfg-race runs each offset from ``rst``. VF 2 is in CONFIG_UNLOCKED
  with stream 0 assigned by BIND, and a CfgWr0 of DW 0x48 with byte enables
  0x3 flips EXT_TAG. The testbench measures the cycles from a call to the
  first beat on ``s_rx`` and to the APB setup phase, schedules both, and
  checks the offset reached. Either the write is applied, LOCK ends OK and
  DEVCTL and snapshot word 1 hold the write, or the write is filtered as
  locked and VF 2 is in ERROR with cause 1 and DEVCTL unchanged. The model
  takes the outcome from the write's completion and checks the LOCK status,
  IF_STATUS and a DEVCTL read against it. The snapshot, which the model does
  not hold, is judged from the registers.
- top-hold-sweep runs 16 reads of 512 bytes of function 1 in RUN on stream 0,
  answered with completions of 64 bytes, so that ``s_rx`` carries a beat in
  every cycle. VF 2 gets a CfgRd, a CfgWr of DEVCTL CERE (allowed while
  locked), a CfgWr of DEVCTL EXT_TAG (error class), or a clear MRd or MWr of
  its BAR0, first offered k cycles after the CMD write of LOCK, STOP, UNLOCK
  from CONFIG_LOCKED or UNLOCK from ERROR entered by FAIL. Offsets run from 0
  until the request has come after the end of the command three times, and
  at least to 30. The testbench keeps one TLP queued for the link and starts
  the CMD write in the cycle that puts the request on a completion boundary.
  A case that misses its offset is run again. The stall is the number of
  cycles with ``s_rx_valid`` high and ``s_rx_ready`` low from the CMD write to
  32 cycles after the later of the command's end and the last request taken.
  It may exceed by at most 2 the worst of the same requests without a
  command, run twice in the state the command starts from and twice in the
  state it leaves, because a held request is decided under the new state and
  a locked-field write that sends its function to ERROR costs a cycle of its
  own. The stall is reported on the result line top-hold-sweep-stall. The
  model takes each outcome that section 10.3 of the specification allows
  from the completions and the transfers at ``m_mmio``, and checks the
  command status, IF_STATUS, DEVCTL and the AER status read back against it.
  After LOCK, snapshot word 1 must match DEVCTL. Two requests a beat apart
  are swept in the same way, and during LOCK a CfgRd of VF 3 offered one to
  four cycles ahead of the request keeps the configuration space busy
  around the decision.
- top-lock-cfg-busy binds VF 2 to stream 0 with no traffic of its own, so
  that it stays quiescent, while the host sends configuration requests to
  other functions every 2 to 12 cycles with at most 16 awaiting their
  completions. The requests are CfgRd0 of register 0 of VF 3, of the PF, of
  both in turn, and a CfgWr of the DEVCTL reporting enables of VF 3 followed
  by reads of DEVCTL and register 0. The large build also sends pairs in one
  beat, a CfgRd0 of VF 3 in segment 0 and a CfgRd0 of the PF or a CfgWr of
  VF 3 in segment 1. LOCK of VF 2 must then end with OK within 32 cycles of
  the cycle in which its CMD write is accepted, the end being the first
  cycle with ``irq`` high. IF_STATUS must show
  CONFIG_LOCKED and the eight snapshot words must match the values built
  from the model's registers, both read while the requests go on. Every
  request must get its completion with the model's data, and VF 2 is stopped
  and bound again for the next period. A LOCK still running after 1,000
  cycles fails its case, and the requests are stopped so that the run goes
  on. VF 2 then gets a CfgWr of DEVCTL CERE taken 4 cycles before to 4 cycles
  after the CMD write, under reads of VF 3 every 6 and every 9 cycles. The
  write must be applied, and LOCK must end with OK within 32 cycles of the
  CMD write or, for a write that it waits for, of the write's completion at
  ``m_tx``. A summary line gives the end of each case.
- top-stream-frame sends a stream MWr of Length 16 DW to VF 1 in RUN whose
  frame is 4, 8 or 20 bytes short or 4 or 8 bytes long, with the counter
  that the sub-stream expects next, followed at once or once the link is
  idle by a correctly framed write with the same counter. The first must be
  dropped and logged as malformed in the PF, and the second must reach
  ``m_mmio``. Each case starts from ``rst``.
- top-rx-mixed fills the link queue in bursts of completions, posted writes
  and reads of 4 to 256 bytes, clear and on a stream. Only a clear TLP of at
  most 8 DW fits in segment 0 beside a second start, which is a write of up to
  20 bytes, a read, or a completion without data (UR status). A beat with
  two completion starts may cost one refused cycle, its own or one within the
  four cycles after it is taken, which is the known limit of the interface
  specification, section 12.3. The test fails on any other beat refused while the credits allow it
  to be offered, beats in which two TLPs end included, on a beat with two
  completion starts that costs more, and on a pair with a completion that it
  never sent. It prints how many beats had two completion starts.
- top-hold-stall keeps 16 DMA reads of 512 bytes open for VF 1 in RUN, each
  answered with 64-byte stream completions, so that ``s_rx`` carries a beat
  in every cycle, and checks this over 400 cycles. VF 2 is bound to the same
  stream with no traffic of its own. For each offset k, the header of a
  CfgRd0 of VF 2 is taken k cycles after the CMD write of LOCK completes,
  and likewise for UNLOCK. The CMD write is placed on the grid of completion
  starts so that the read is the next TLP at that cycle, in segment 0 and,
  in the large build, in segment 1. The refused cycles from the CMD write to
  64 cycles after the command's end, less those of the same read with no
  command in the same segment, must stay within the specification's limit
  of 2 cycles. Offsets run from 0 to at least 30 and to 4 cycles past the
  latest end seen. The model checks the
  read's completion and the command's status, and a read taken after
  CMD_STATUS shows the end must see the new state.
- top-hold-steady keeps the traffic of top-hold-stall, and the host reads
  VF 2 at a steady rate. Each period it puts one CfgRd0 of register 0, two
  of them back to back, or one of VF 3 with one of VF 2 right behind it at
  the head of the link queue. The round trip of one read and of two, from
  the first read of VF 2 taken at ``s_rx`` to the last beat of the last
  completion of VF 2 at ``m_tx``, is measured first in CONFIG_UNLOCKED and in
  RUN. One read runs every period from 2 cycles below to 2 above its round
  trip, and both two-read patterns every 39, 40 and 41 cycles. The fast
  pattern reads VF 2 after gaps of 4, 5, 6, 7 and 8 cycles in turn, five
  reads every 30 cycles, and skips a read while 16 await their completions.
  The CMD write of LOCK, STOP, UNLOCK from CONFIG_LOCKED or UNLOCK from
  ERROR entered by FAIL is placed with the reads, half a period after them
  and 2, 4 and 6 cycles before the next ones, and for the fast pattern at
  every third cycle of its period. Reads of earlier periods may still wait on the link
  then. In
  the large build the first read after the write falls in each segment in
  turn. VF 2 has no other traffic, so it stays quiescent under every
  pattern. The end of the command is the rise of ``irq``. LOCK must end
  within 32 cycles of its CMD write (specification section 6.4). STOP and
  UNLOCK take no snapshot but wait for the scrub, so they must end within
  32 cycles of the later of the CMD write and the fall of ``scrub_ack`` that
  ends the scrub. The end is reported on the result line top-hold-steady-end,
  and a command still running 400 cycles after its CMD write fails its case,
  after which the reads stop so that it can end. The stall is the number of
  cycles with ``s_rx_valid`` high and ``s_rx_ready`` low from the CMD write to
  the end. It may exceed by at most 2 that of the same reads over as many
  cycles at the same offset with no command, in the state that the command
  leaves, and it is reported on the result line top-hold-steady-stall. Every
  read must be answered exactly once, and the model checks the data, status
  and protection of every completion, the command's status and IF_STATUS.
  A summary line per command and pattern gives the worst stall and the
  longest end. A passing run takes at most 150,000 cycles in each build.
- top-cfg-bind has the host read the configuration space of VF 2 at a
  steady rate while firmware changes its binding. A CfgRd0 of one of eleven
  registers whose values the model holds (from register 0 to the AER
  header) is sent every 3 to 8 cycles, at a fixed gap or drawn anew for each
  read, with at most 16 awaiting their completions, from 40 cycles before
  the CMD write to 48 cycles after the command's end. Function 1 runs on
  stream 0 and is either idle or keeps ``s_rx`` full of stream completions
  and ``m_tx`` busy with its DMA writes, which the completions of VF 2 may
  not pass. Under the reads VF 2 is locked and unlocked from CONFIG_LOCKED,
  and stopped from RUN, on stream 0. LOCK must end within 32 cycles of the
  CMD write, and IF_STATUS and the snapshot are checked after it. LOCK is
  also run with an allowed CfgWr of DEVCTL every 20 to 40 cycles, after
  which DEVCTL must hold the last value written. Last, VF 2 runs alone on
  stream 1 and is sent to ERROR by FAIL, and STREAM_OFF of stream 1 and
  UNLOCK from ERROR are run under the reads. Every request must be answered
  exactly once with Successful Completion, a read with the model's data,
  and never as CA. A completion that leaves by the CMD write must have the
  old protection, and that of a request taken after the end the new one.
  Between the two either is accepted, and every kind of case must see
  such completions. The writes pause before each CMD write until none
  waits on the link, so that the model takes the command ahead of every
  write that the block can hold. A command that has not ended 256
  cycles (LOCK) or 600 cycles (the others) after its CMD write fails its
  case, and the reads are stopped so that it can end and the run go on.
- top-perf-events also sends a CfgRd0 of the spare function during each LOCK
  and UNLOCK. LOCK reads are taken 0 to 6 cycles after the CMD write and 2
  cycles after the latest end seen. UNLOCK reads are taken at the CMD write,
  from 1 cycle before to 4 cycles after the fall of ``scrub_ack``, whose
  timing the accelerator holds onto the grid of completion starts, and after
  the end. The read's beat carries data, so each event keeps the
  specification's limit of 2 idle beats. A read taken after the command's
  end must meet the new state. Where the completions of earlier reads flip
  from the old state to the new is free (specification section 10.3) and
  is only reported.
- top-np-drain sends MMIO reads of every length from 1
  to 1,024 DW, trimmed by their byte enables, and reads with no enabled byte,
  then 19,200 more non-posted TLPs, of which one in eight is a short read and
  the rest configuration writes. The MMIO target answers after 40 to 240
  cycles and takes an address in 40% of cycles. A leak of one credit per
  1,000 TLPs would use up the 16 header credits after 16,000 non-posted TLPs,
  and the 16 data credits after 16,000 configuration writes, and the run is
  longer than that. At the end every advertised non-posted header and data
  credit must have been returned.
- top-tx-two-starts sends the clear MRds of one-beat DMA reads on eight AXI IDs,
  one-beat DMA writes, MSI-X messages and configuration completions of the PF
  and two VFs back to back, with wide credit windows, first with ``m_tx_ready``
  high and then low in three cycles of four, so that every queue holds several
  TLPs. Each of these TLPs that starts in segment 0 ends there or in segment
  0 of the next beat, and the test fails when no beat of the large build
  carries two TLP starts.

The random tests are shaped by the rules below.

- A run is a sequence of epochs of 160 operations. At most one event is
  drawn in an epoch (up to three in top-random-block), and key loads and the
  repair of what the events broke happen between epochs, with the link idle.
  Every epoch ends with IF_STATUS of every function, STREAM_STATUS of every
  stream, IRQ_STATUS bits 3, 4, 5 and 7 and DISCARD_COUNT compared with the
  model.
- At the end of every epoch the AER status, correctable status and header
  log of every function are read, once its scrub handshakes have ended, and
  the status is then cleared by writing ones, as is IRQ_STATUS bit 5. A VF
  that does not exist, and a function bound to a failed stream, is read at
  a later epoch. Where the specification lets an error be logged or dropped,
  for the order of errors from different units and for the TLPs that
  ``link_reset`` cuts off, the model accepts every outcome and then takes
  what was read.
- A failed stream drops the later completions of its reads, whose tags then
  retire only after the completion timeout and the orphan hold. UNLOCK of a
  function of the stream may therefore wait up to 2 x 1.25 x 2^16 cycles
  plus 1,024 from the last beat of the failing TLP, since the specification
  bounds the hold only from below and the test takes it as long as the
  timeout. Every other command must end within 20,000 polls of CMD_STATUS,
  about 60,000 cycles.
- The watchdog of top-random-events covers that wait after each of the ten
  stream failures of its seed, on top of four passing runs, because a wait
  that the specification allows must not stop the test.
- The test of the whole block (top-random-block) binds three functions in
  four, dealt over every stream in turn, and draws zero to three events at
  random operations of each epoch from every kind below. ``rst`` and
  ``link_reset`` each come on two epochs drawn from 2 to 31, at a random
  operation, and the epoch's traffic and events stop there. Spare keys are
  also loaded under traffic, for a key set that neither side has used since
  the link was last idle. The run ends once ``s_rx`` has carried 10,000 TLPs
  and every reset of its schedule has come. Its watchdog covers the UNLOCK
  wait once per epoch with a failed stream, on top of four passing runs.
- A TLP whose last beat has not been taken on ``s_rx`` when ``link_reset``
  rises is discarded unchecked, so the model takes back the ERROR entries
  and the stream failure that it had given that TLP.

The event kinds of top-random-block are given in the table below.

==================  ================================================================
Kind                Stimulus
==================  ================================================================
tag_failure         Stream posted write with a tag that fails
counter_mismatch    Stream posted write with a counter of 0xFFFFFFF0 to 0xFFFFFFFF
forged_request      MMIO request of a running function on another active stream
forged_cpl_stream   A read's completion, then a copy with other data on another
                    active stream
forged_cpl_tag      Completion of a running function's read with a failing tag
unbound             Clear MMIO request to a running function
poisoned_cpl        The next completion of the oldest waiting read, poisoned
ur_completion       UR completion ending the oldest waiting read
ca_completion       CA completion ending the oldest waiting read
mmio_slverr         SLVERR on one to three later MMIO write responses
mmio_r_slverr       SLVERR on the last beat of one of the next four MMIO read bursts
mmio_decerr         DECERR on the last beat of one of the next four MMIO read bursts
locked_write        Write of the command register of a running function
flr_locked          Initiate FLR of a running function
flr_unlocked        Initiate FLR of an unbound VF
key_load            Spare keys of one direction of one stream
rst                 ``rst`` for one to eight cycles
link_reset          ``link_reset`` for one to eight cycles
==================  ================================================================

5 Cover points
==============

Cover points are SystemVerilog ``cover property`` statements bound to the
top-level testbench. They see only the ports of ``spk_top`` and the
testbench's own signals, and every name below is the label of one of them.
The coverage build counts their hits in every test, and the coverage report
lists each point with its hits and the tests that hit it. The tests named
below hit the point in the large build. A point that no test hits yet is
waived, and the waiver list of the coverage build gives the reason.

5.1 Receive stream
------------------

Each receive point is taken on a beat accepted at ``s_rx``. Kinds are posted (MWr, messages), non-posted (MRd, configuration requests) and completion (Cpl, CplD).

The cover points of this group are listed below.

============================  =========================================================================================================  ==============================================================
Cover point                   Event                                                                                                      Tests that hit it
============================  =========================================================================================================  ==============================================================
c_rx_two_starts_p_p           Two TLP starts in one beat, posted then posted (large build)                                               top-msix-burst, top-msix, top-mmio-clear and 5 more
c_rx_two_starts_p_np          Two starts, posted then non-posted                                                                         top-doe, top-link-reset, top-mmio-clear and 4 more
c_rx_two_starts_p_cpl         Two starts, posted then completion                                                                         top-rx-mixed
c_rx_two_starts_np_p          Two starts, non-posted then posted                                                                         top-mmio-clear, top-credits, top-keyset-beat and 6 more
c_rx_two_starts_np_np         Two starts, non-posted then non-posted                                                                     top-doe, top-enum, top-aer and 31 more
c_rx_two_starts_np_cpl        Two starts, non-posted then completion                                                                     top-fence-write, top-random-2
c_rx_two_starts_cpl_p         Two starts, completion then posted                                                                         top-rx-mixed
c_rx_two_starts_cpl_np        Two starts, completion then non-posted                                                                     top-rx-mixed
c_rx_two_starts_cpl_cpl       Two starts, completion then completion                                                                     top-rx-mixed
c_rx_end_and_start            A TLP ends in segment 0 and another starts in segment 1                                                    top-random, top-random-2, top-dma-clear and 19 more
c_rx_mwr_clear                MWr in clear                                                                                               top-msix-burst, top-mmio-clear, top-credits and 11 more
c_rx_mwr_stream               MWr on a stream                                                                                            top-perf-mixed, top-keyset-beat, top-fence-write and 18 more
c_rx_mrd_clear                MRd in clear                                                                                               top-mmio-clear, top-credits, top-msix and 5 more
c_rx_mrd_stream               MRd on a stream                                                                                            top-keyset-beat, top-msix, top-fence-write and 15 more
c_rx_cfgrd                    CfgRd (always clear)                                                                                       top-doe, top-enum, top-aer and 9 more
c_rx_cfgwr                    CfgWr (always clear)                                                                                       top-doe, top-aer, top-perf-events and 31 more
c_rx_cpl_clear                Cpl in clear                                                                                               top-aer
c_rx_cpl_stream               Cpl on a stream                                                                                            top-rx-status
c_rx_cpld_clear               CplD in clear                                                                                              top-random, top-random-2, top-dma-clear and 10 more
c_rx_cpld_stream              CplD on a stream                                                                                           top-perf-events, top-perf-mixed, top-random and 18 more
c_rx_msg_clear                Message in clear                                                                                           top-rx-status
c_rx_msg_stream               Message on a stream                                                                                        top-rx-kinds
c_rx_unsupported              A clear TLP of a type outside the list above (I/O, atomic, locked read)                                    top-rx-status, top-rx-kinds
c_rx_cpl_sc                   A completion with Successful Completion status                                                             top-perf-events, top-perf-mixed, top-random and 21 more
c_rx_cpl_ur                   A completion with UR status                                                                                top-aer, top-rx-status, top-rx-mixed
c_rx_cpl_crs                  A completion with CRS status                                                                               top-rx-status
c_rx_cpl_ca                   A completion with CA status                                                                                top-aer, top-rx-status
c_rx_cpl_poisoned             A poisoned CplD                                                                                            top-rx-status, top-rx-kinds
c_rx_counter_max              A stream TLP that carries the all-ones counter                                                             top-counter-max
c_rx_keyset_switch_beat       A stream TLP ends in segment 0 and the next TLP of its stream starts in segment 1 under the other key set  top-keyset-beat
c_rx_cfgwr_beside_stream_mwr  A CfgWr and a stream MWr to the same function start in one beat                                            top-lock-beat, top-special
c_rx_ready_low                ``s_rx_valid`` high with ``s_rx_ready`` low outside reset                                                  top-doe, top-enum, top-aer and 31 more
c_rx_credit_ph_full           Every posted header credit held by the block                                                               top-perf-mixed, top-msix-burst, top-mmio-clear
c_rx_credit_pd_full           Less than 16 posted data credits left to the controller                                                    top-credit-limits
c_rx_credit_nph_full          Every non-posted header credit held                                                                        top-credits, top-mmio-clear, top-keyset-beat and 1 more
c_rx_credit_npd_full          Every non-posted data credit held                                                                          top-credit-limits-small (small build only)
c_rx_flr_pf                   Initiate FLR written 1 to the PF                                                                           top-review
c_rx_flr_vf                   Initiate FLR written 1 to a VF                                                                             top-fence-flr-error, top-fence-flr, top-fence-write and 2 more
============================  =========================================================================================================  ==============================================================

5.2 Transmit stream
-------------------

Each transmit point is taken on a beat accepted at ``m_tx`` unless it names the held state.

The cover points of this group are listed below.

=======================  =========================================================================================================  ===============================================================
Cover point              Event                                                                                                      Tests that hit it
=======================  =========================================================================================================  ===============================================================
c_tx_two_starts          Two TLP starts in one beat (large build)                                                                   top-dma-clear, top-credit-limits, top-stream
c_tx_end_and_start       A TLP ends in segment 0 and another starts in segment 1                                                    top-keyset-beat, top-random, top-random-2 and 10 more
c_tx_keyset_switch_beat  A stream TLP ends in segment 0 and the next TLP of its stream starts in segment 1 under the other key set  top-keyset-beat
c_tx_mwr_clear           MWr in clear                                                                                               top-msix-burst, top-dma-clear, top-random and 4 more
c_tx_mwr_stream          MWr on a stream                                                                                            top-perf-events, top-keyset-beat, top-random-2 and 18 more
c_tx_mrd_clear           MRd in clear                                                                                               top-random, top-random-2, top-dma-clear and 10 more
c_tx_mrd_stream          MRd on a stream                                                                                            top-perf-events, top-perf-mixed, top-flr-reassign and 19 more
c_tx_cpld_clear          CplD in clear                                                                                              top-doe, top-enum, top-aer and 13 more
c_tx_cpld_stream         CplD on a stream                                                                                           top-keyset-beat, top-random-2, top-random and 16 more
c_tx_cpl_ur              A UR completion sent                                                                                       top-aer, top-enum, top-lock-wait and 2 more
c_tx_cpl_ca              A CA completion sent                                                                                       top-fence-write, top-fence-teardown, top-fence-error and 4 more
c_tx_discard             A discard TLP sent                                                                                         top-fence-write, top-counter-queue, top-fence-error and 1 more
c_tx_counter_max         A stream TLP sent with the all-ones counter                                                                top-counter-max, top-counter-queue
c_tx_ready_low_held      A beat held over a cycle with ``m_tx_ready`` low                                                           top-credits, top-random-2, top-msix-burst and 8 more
c_tx_credit_ph_out       No posted header credit left                                                                               top-credits
c_tx_credit_pd_out       Less than 16 posted data credits left                                                                      top-credit-limits
c_tx_credit_nph_out      No non-posted header credit left                                                                           top-credit-limits
=======================  =========================================================================================================  ===============================================================

5.3 MMIO master and DMA slave
-----------------------------

The block accepts every B and R beat of the MMIO master, so those two channels have no backpressure point. The DMA slave answers only OKAY and SLVERR, so DECERR is covered on the MMIO master, where it ends a read with UR. A burst must not cross 4 KiB in AXI, so a full-width DMA burst has at most 64 beats in the large build and 128 in the small build. A 256-beat burst is therefore a narrow one of 16 bytes a beat or less, which the slave refuses with SLVERR.

The cover points of this group are listed below.

==================  ==================================================  =============================================================
Cover point         Event                                               Tests that hit it
==================  ==================================================  =============================================================
c_mmio_aw_stall     ``m_mmio`` AW held by the slave                     top-credits, top-random, top-review and 2 more
c_mmio_w_stall      ``m_mmio`` W held by the slave                      top-credits, top-random, top-review and 2 more
c_mmio_ar_stall     ``m_mmio`` AR held by the slave                     top-credits, top-random, top-mmio-clear and 1 more
c_mmio_aw_one_beat  A one-beat write burst                              top-keyset-beat, top-perf-mixed, top-mmio-clear and 15 more
c_mmio_aw_longest   A write burst of 32 or 33 beats (256-byte payload)  top-perf-mixed, top-mmio-clear
c_mmio_ar_one_beat  A one-beat read burst                               top-mmio-clear, top-random-2, top-random and 16 more
c_mmio_ar_longest   An 8-beat read burst                                top-mmio-clear, top-random-2, top-credits and 4 more
c_mmio_b_slverr     A write answered with SLVERR                        top-aer
c_mmio_r_slverr     A read beat answered with SLVERR                    top-mmio-errors
c_mmio_r_decerr     A read beat answered with DECERR                    top-mmio-errors
c_dma_aw_stall      ``s_dma`` AW held by the block                      top-perf-events, top-keyset-beat, top-random-2 and 16 more
c_dma_w_stall       ``s_dma`` W held by the block                       top-perf-events, top-keyset-beat, top-random-2 and 22 more
c_dma_ar_stall      ``s_dma`` AR held by the block                      top-perf-events, top-perf-mixed, top-random and 14 more
c_dma_b_stall       ``s_dma`` B held by the accelerator                 top-credits, top-dma-clear, top-random
c_dma_r_stall       ``s_dma`` R held by the accelerator                 top-random-2, top-random, top-credits and 2 more
c_dma_aw_one_beat   A one-beat write burst                              top-keyset-beat, top-fence-write, top-special and 16 more
c_dma_aw_longest    A 256-beat write burst                              top-dma-longest
c_dma_ar_one_beat   A one-beat read burst                               top-flr-reassign, top-perf-mixed, top-fence-write and 19 more
c_dma_ar_longest    A 256-beat read burst                               top-dma-longest
c_dma_b_slverr      A write answered with SLVERR                        top-counter-queue, top-dma-clear, top-fence-error and 7 more
c_dma_r_slverr      A read beat answered with SLVERR                    top-fence-write, top-fence-error, top-fence-stop and 15 more
==================  ==================================================  =============================================================

5.4 Resets
----------

A burst is open between its first and its last data beat, and a TLP between its first and its last beat at ``s_rx``. The first cycle after a reset is the cycle in which the reset input is first seen low.

The cover points of this group are listed below.

=============================  ==================================================================  =================================================================
Cover point                    Event                                                               Tests that hit it
=============================  ==================================================================  =================================================================
c_rst_mmio_burst               ``rst`` rises with an ``m_mmio`` burst open                         top-aer-timeout, top-dma-clear, top-fence-error and 4 more
c_rst_dma_burst                ``rst`` rises with an ``s_dma`` burst open                          top-counter-max, top-counter-queue, top-dma-clear and 7 more
c_rst_rx_tlp                   ``rst`` rises inside a received TLP                                 top-counter-queue, top-fence-error, top-fence-tag-fail and 5 more
c_link_reset_mmio_burst        ``link_reset`` rises with an ``m_mmio`` burst open                  top-link-reset-axi
c_link_reset_dma_burst         ``link_reset`` rises with an ``s_dma`` burst open                   top-link-reset
c_link_reset_rx_tlp            ``link_reset`` rises inside a received TLP                          top-first-access
c_first_rx_after_rst           A beat offered at ``s_rx`` in the first cycle after ``rst``         top-first-access, top-first-access-small
c_first_apb_after_rst          An APB access in the first cycle after ``rst``                      top-reset
c_first_dma_after_rst          A DMA AW or AR offered in the first cycle after ``rst``             top-first-access, top-first-access-small
c_first_msix_after_rst         An interrupt request in the first cycle after ``rst``               top-first-access, top-first-access-small
c_first_rx_after_link_reset    A beat offered at ``s_rx`` in the first cycle after ``link_reset``  top-first-access, top-first-access-small
c_first_apb_after_link_reset   An APB access in the first cycle after ``link_reset``               top-link-reset
c_first_dma_after_link_reset   A DMA AW or AR offered in the first cycle after ``link_reset``      top-link-reset
c_first_msix_after_link_reset  An interrupt request in the first cycle after ``link_reset``        top-first-access, top-first-access-small
=============================  ==================================================================  =================================================================

5.5 Scrub handshake
-------------------

Function 0 is the PF and every other function is a VF.

The cover points of this group are listed below.

=================  ================================================================  ===========================================================
Cover point        Event                                                             Tests that hit it
=================  ================================================================  ===========================================================
c_scrub_req_pf     ``scrub_req`` of the PF rises                                     top-review
c_scrub_done_pf    ``scrub_ack`` of the PF falls, which ends its scrub               top-review
c_scrub_req_vf     ``scrub_req`` of a VF rises                                       top-perf-events, top-fence-teardown, top-review and 15 more
c_scrub_done_vf    ``scrub_ack`` of a VF falls                                       top-perf-events, top-review, top-fence-teardown and 15 more
c_scrub_tags_open  ``scrub_req`` rises while read tags of its function are orphaned  top-scrub-orphaned, top-scrub-orphaned-small
=================  ================================================================  ===========================================================

5.6 Interfaces, commands and streams
------------------------------------

Interface states, ERROR causes and stream failures are taken from firmware reads of IF_STATUS and STREAM_STATUS, and command results from reads of CMD_STATUS with busy clear. A command that ends with OK is the state transition that it names.

The cover points of this group are listed below.

=======================  ===============================================================  ===================================================================
Cover point              Event                                                            Tests that hit it
=======================  ===============================================================  ===================================================================
c_if_unlocked            IF_STATUS reads CONFIG_UNLOCKED                                  top-review, top-enum, top-lock-beat and 13 more
c_if_locked              IF_STATUS reads CONFIG_LOCKED                                    top-lock-wait
c_if_run                 IF_STATUS reads RUN                                              top-fence-stop, top-flr-reassign, top-fence-error and 13 more
c_if_error               IF_STATUS reads ERROR                                            top-review, top-fence-tag-fail, top-fence-write and 14 more
c_if_waiting             IF_STATUS shows a wait for quiescence                            top-review, top-fence-error, top-fence-flr and 3 more
c_if_fenced              IF_STATUS shows the fence                                        top-review, top-fence-tag-fail, top-fence-write and 15 more
c_error_locked_write     ERROR cause 1, locked-field write or bus change                  top-fence-write, top-lock-beat, top-review and 1 more
c_error_flr              ERROR cause 2, Initiate FLR while locked                         top-fence-flr, top-fence-write, top-flr-reassign
c_error_stream           ERROR cause 3, its stream failed                                 top-fence-tag-fail, top-counter-max, top-counter-queue and 5 more
c_error_link_reset       ERROR cause 4, ``link_reset``                                    top-link-reset
c_error_pf_event         ERROR cause 5, PF event                                          top-review, top-fence-write
c_error_fail_cmd         ERROR cause 6, FAIL command                                      top-fence-error, top-fence-teardown, top-fence-flr-error and 2 more
c_cmd_bind               BIND ends with OK                                                top-perf-events, top-perf-mixed, top-review and 25 more
c_cmd_lock               LOCK ends with OK (CONFIG_UNLOCKED to CONFIG_LOCKED)             top-perf-events, top-perf-mixed, top-fence-write and 25 more
c_cmd_start              START ends with OK (CONFIG_LOCKED to RUN)                        top-perf-events, top-perf-mixed, top-fence-write and 25 more
c_cmd_stop               STOP ends with OK (RUN or CONFIG_LOCKED to CONFIG_UNLOCKED)      top-fence-stop
c_cmd_unlock             UNLOCK ends with OK (ERROR or CONFIG_LOCKED to CONFIG_UNLOCKED)  top-perf-events, top-review, top-fence-teardown and 8 more
c_cmd_fail               FAIL ends with OK (to ERROR)                                     top-fence-teardown, top-fence-error, top-fence-flr-error and 2 more
c_cmd_stream_on          STREAM_ON ends with OK                                           top-perf-events, top-perf-mixed, top-review and 25 more
c_cmd_stream_off         STREAM_OFF ends with OK                                          top-fence-teardown, top-review, top-aer and 2 more
c_cmd_keyset             KEYSET ends with OK                                              top-keyset-beat, top-perf-events, top-random-2 and 2 more
c_cmd_zeroize            ZEROIZE ends with OK                                             top-review
c_cmd_bad_state          A command ends with BAD_STATE                                    top-review
c_cmd_bad_arg            A command ends with BAD_ARG                                      top-firmware
c_cmd_bad_stream         A command ends with BAD_STREAM                                   top-firmware
c_cmd_key_invalid        A command ends with KEY_INVALID                                  top-firmware
c_cmd_busy               CMD_STATUS reads BUSY after a CMD write during a command         top-firmware
c_stream_fail_tag        A stream failed on a tag                                         top-fence-tag-fail, top-aer, top-special and 1 more
c_stream_fail_counter    A stream failed on a counter mismatch                            top-firmware
c_stream_fail_exhausted  A stream failed on an exhausted counter                          top-counter-max, top-counter-queue
c_stream_fail_key        A stream failed on an invalid key                                top-forge, top-review
c_key_load_refused       KEY_STATUS shows a refused key load                              top-firmware
c_hold_request           A request of a function waits at the router under its hold       top-hold-sweep, top-hold-sweep-small, top-hold-stall and 4 more
c_hold_retry             The hold ends while the command still waits                      top-hold-msix, top-hold-msix-small
c_snap_wait              LOCK moves its function, then waits for the snapshot             top-lock-cfg-busy, top-lock-cfg-busy-small
=======================  ===============================================================  ===================================================================

5.7 Write filter
----------------

A function counts as locked from a firmware read of IF_STATUS that shows CONFIG_LOCKED or RUN until the next read of it. The outcome of an allowed or ignored write is not seen at the ports without a read back, which the configuration space unit test does. The ERROR outcome is c_error_locked_write.

The cover points of this group are listed below.

=================  =================================================================================  =================
Cover point        Event                                                                              Tests that hit it
=================  =================================================================================  =================
c_wf_allow_field   A CfgWr to a locked function at an allowed field (AER, DEVCTL reporting enables)   top-review
c_wf_ignore_field  A CfgWr to a locked function at an ignored field (ID, class, security capability)  top-firmware
c_wf_error_field   A CfgWr to a locked function at an error-class field (BAR0, DEVCTL byte 1)         top-firmware
=================  =================================================================================  =================

5.8 MSI-X, AER and DOE
----------------------

An MSI-X message is the only MWr of one DW with First DW BE 0xF that the block sends. Table and PBA accesses are recognized by the BAR addresses that the testbench assigns.

The cover points of this group are listed below.

===================  =================================================  =================================
Cover point          Event                                              Tests that hit it
===================  =================================================  =================================
c_msix_taken         An interrupt request taken at ``s_msix``           top-msix-burst, top-msix
c_msix_stall         An interrupt request held by ``s_msix_ready`` low  top-msix-burst
c_msix_message       An MSI-X MWr sent                                  top-msix-burst, top-msix, top-doe
c_msix_mask_write    A host write sets the Mask bit of a table entry    top-msix
c_msix_pending_read  A PBA read returns a pending bit                   top-msix
c_aer_nonfatal       ERR_NONFATAL sent                                  top-aer, top-aer-timeout
c_aer_fatal          ERR_FATAL sent                                     top-aer
c_aer_logged         IRQ_STATUS shows an AER error logged               top-aer, top-aer-timeout
c_doe_go             The host writes DOE Go                             top-doe
c_doe_abort          The host writes DOE Abort                          top-doe
c_doe_request_ready  DOE_STATUS shows Request ready                     top-doe
c_doe_object_ready   DOE_STATUS shows Data Object Ready                 top-firmware
c_doe_error          DOE_STATUS shows Error                             top-firmware
c_doe_aborted        DOE_STATUS shows Aborted                           top-doe
===================  =================================================  =================================

5.9 APB and interrupt
---------------------

The cover points of this group are listed below.

============  ===================================================  =================
Cover point   Event                                                Tests that hit it
============  ===================================================  =================
c_apb_wait    An APB access with wait states                       top-doe
c_apb_slverr  An APB access outside the map answered with PSLVERR  top-firmware
c_irq         ``irq`` rises                                        top-firmware
============  ===================================================  =================

6 Proofs
========

The five properties of the requirements are proved in SymbiYosys at two
functions, two streams and a shortened counter. Each is also written as a
concurrent assertion in the unit checkers, so it is checked in every
simulation run as well.

==========================  ===========  ======================================================
Target                      Task         Property
==========================  ===========  ======================================================
formal-locked-field         induction    A locked field never changes while its interface is
                                         CONFIG_LOCKED or RUN
formal-bound-encrypted      depth 18     No TLP of a bound function leaves unencrypted
formal-tag-fail             depth 12     No byte of a TLP that failed its tag reaches AXI
formal-counter-once         induction    No key and counter pair transmits twice
formal-tag-retire           induction    Every read tag retires exactly once
==========================  ===========  ======================================================

A proof passes only when its task ends in PASS. A bounded proof states its
depth in its script and holds only up to that depth. A failed, undecided or
timed-out proof fails ``make formal``.

The counter-once and tag-retire harnesses assert invariants over internal
state that make their properties inductive. For counter-once these are that
the counter read for the staged TLP equals the table entry of its key, and
that once the watched pair is taken every later counter of that key is above
it until the key runs out of counters. For tag-retire these are that a tag is
live exactly while its table state is not free, that the free pick holds a
free tag, that a retiring tag has sent its MRd, and that the queued MRds hold
distinct live tags that are not yet sent. Each invariant is proved together
with the property.

7 Mutants
=========

Thirty one-line faults are drawn once across the units, half of them in
control logic, and kept in the mutant table as the old text, the new text
and the test that must catch it. ``make mutants`` applies each one to a copy
of the RTL and runs its test. A mutant is caught when its test fails. A
mutant that survives gets a new test or a proof of equivalence, and at most
two may be waived, each with a reason.

8 Coverage goals
================

The coverage build measures the RTL's lines and branches over every unit and
top-level test, merged across both builds. The goals are listed below.

==================  ======  ============================================================
Measure             Goal    How the result is read
==================  ======  ============================================================
Lines               90%     Total over the RTL after exclusions
Branches            90%     Total over the RTL after exclusions
Cover points        all     Every point of section 5 hit at least once, or waived
==================  ======  ============================================================

Every excluded range of RTL lines and every waived cover point is listed
with its reason in the coverage build's exclusion and waiver lists, and the
report repeats each one. With ``COVERAGE_ENFORCE=1`` the report fails below
either percentage goal and on a cover point that is not waived and has no
hit or is missing from the coverage data. It also fails, whether enforced or
not, on a cover point of this plan that has no ``cover property``, on a
``cover property`` that this plan does not list, on a waiver of a name that
is not a cover point and on an exclusion that covers no line.
