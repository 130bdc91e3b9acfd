# Spica-EP

Spica-EP is the PCIe endpoint transaction layer of a confidential-computing
inference card. It serves one physical function and up to 63 virtual
functions, each an assignable trusted device interface with a
hardware-enforced lock state, and carries their trusted traffic on selective
streams protected by AES-256-GCM. Firmware binds each function to a stream,
locks its configuration and starts it. A host write that changes a locked
field sends the function to ERROR, which fences it and scrubs its accelerator
state. MSI-X tables, AER logging with error messages, and a DOE mailbox that
carries the security protocol messages between the host and firmware complete
the endpoint.

The design is Verilog-2005 RTL with SystemVerilog testbenches. The
specification is [doc/interface.rst](doc/interface.rst), and the design
review is [doc/design_review.rst](doc/design_review.rst). Software sees the
block through [sw/include/spk_regs.h](sw/include/spk_regs.h).

## Block diagram

```
                +------------------------------- spk_top -------------------------------+
 RX TLP stream  |  rx_parser -> rx_router -> rx_stream --(P, NP)--> mmio -----------------+--> m_mmio AXI4 (64)
 -------------->|     |            |  |         |  ^               |                     |
 credit return  |     |            |  |         |  +-- gcm (rx) <- key_store -> gcm (tx)  |
 <--------------|     |            |  |         +--(CPL rows)--> dma ---------------------+<-> s_dma AXI4 (512)
 TX TLP stream  |     |            |  +-> cfg <-> tdi       table and PBA |               |
 <--------------|     |            |       |  +-> doe                     v               |
 credit limits  |     +--- error events ---+--+-------------------> msix_err <------------+--- s_msix
 -------------->|  tx_stream <---- completions, MSI-X writes, error messages, dma MWr/MRd |
                |  apb (registers, key load, commands, DOE firmware side) <-- s_apb, irq |
                |  scrub_req / scrub_ack per function <--> tdi                           |
                +-----------------------------------------------------------------------+
```
## Features

| Feature | Large build | Small build |
|---|---|---|
| TLP streams | 512 bits, two starts per beat | 256 bits, one start per beat |
| Functions | PF and 63 VFs | PF and 15 VFs |
| Selective streams | 16 | 4 |
| AES-256 lanes per direction | 4 | 2 |
| Outstanding DMA reads | 128, 64 KiB completion buffer | 32, 16 KiB |
| MMIO master | AXI4, 64 bits | AXI4, 64 bits |
| DMA slave | AXI4, 512 bits | AXI4, 256 bits |
| MSI-X vectors | 32 for the PF, 8 per VF | 32 for the PF, 8 per VF |
| AER | every function, with ERR_NONFATAL and ERR_FATAL messages | same |
| DOE mailbox | PF, 4 KiB each way | same |

Both builds come from one source. `rtl/spk_top_large.f` and
`rtl/spk_top_small.f` are their file lists.

## Running

The test command is `make ci`. It runs `make lint` and `make elab`, and then
two halves side by side: `make mutants` followed by `make formal`, and
`make test` on the coverage builds followed by the coverage report. The
report fails below 90% of lines or of branches in total, and on a cover point
of the test plan that no test hits and that is not waived. Job counts follow
the cores that `nproc` reports. `.ci/run` installs the Python packages of
`requirements.txt` and calls it.

| Target | What it runs |
|---|---|
| `make lint` | Lint of both builds with Verilator `-Wall` and slang |
| `make elab` | Structural lint of both builds by the synthesis tool (no latch, loop, undriven or multiply driven net) |
| `make test` | Unit and top-level tests on fixed seeds with assertions on |
| `make mutants` | Mutants of the units whose tests pass |
| `make coverage` | `make test` on builds with Verilator line coverage, then the merged line and branch figures of each RTL file against 90% in `build/coverage/report/` |
| `make formal` | SymbiYosys proofs at the proof sizes, with the result, depth and time of each task |
| `make model` | Protocol models, outside continuous integration |
| `make pnr` | Synthesis, layout and equivalence check of the layouts below, outside continuous integration |

The tools and their versions are listed in [tools/README.rst](tools/README.rst).

Coverage counts the points that Verilator 5.052 places with `--coverage-line`
in the RTL files. A line point is a block of statements, a case item or an
`else if` arm. A branch point is one arm of an `if`, with the empty `else`
counted too, or one arm of a `?:`. A point is hit when any instance of its
module reaches it. Testbenches and checkers are not counted, and an RTL file
of the file lists in which no point was recorded is named in the report. Lines
are left out only through `dv/coverage/exclusions.txt`, each range with its
reason, and an exclusion that matches no point fails the report. A missing or
unreadable coverage file fails `make coverage`. A file under 90% is marked in
the report. The total fails the target only with `COVERAGE_ENFORCE=1`, which
`make ci` sets.

The test plan and its cover points are in
[doc/verification.rst](doc/verification.rst). Each cover point is a `cover
property` in `dv/checkers/spk_top_cover.sv`, counted with `--coverage-user`
in the coverage builds. A cover point that no test hits is listed with its
reason in `dv/coverage/cover_waivers.txt`, and each of them is a known issue.

The unit checkers in `dv/checkers/` are bound in the unit testbenches and in
both top-level builds of both simulators, so the concurrent assertions of
the five proof properties run in every top-level test.

## Measured results

The figures below were measured by the make target named with each. Unit
figures come from the unit testbenches, some with a behavioural model of a
neighbouring unit, as noted. Top-level figures come from the large build
unless the small build is named.

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Unit tests, both builds | every unit test passes | all pass | `make test` |
| Top-level tests of host MMIO, DMA in clear and on a stream, credits, resets, random traffic, MSI-X and DOE, both builds | pass | all pass | `make test` |
| Top-level tests of fences, resets, lock enforcement and error logging under traffic | pass | all pass | `make test` |
| GCM datapath, 256-byte messages back to back | one message every 5.00 cycles, no bubble | every 5 cycles | `make test-gcm` |
| GCM datapath latency, input beat to output beat | 15 cycles | | `make test-gcm` |
| Transmit idle beats, 20,000 256-byte posted writes on 16 streams | 0.00% of 100,000 beats | at most 5% | `make test-top-perf-posted` |
| Receive idle beats, 20,000 256-byte posted writes on 16 streams | 85.5% | at most 5% | `make test-top-perf-posted` |
| Receive idle beats, 20,000 256-byte stream completions | 0.00% of 100,000 beats | at most 5% | `make test-top-perf-cpl` |
| Mixed receive traffic of 4 to 256 bytes at full rate | no beat refused within the credits | none refused | `make test-top-perf-mixed` |
| Receive stream engine at full rate with two starts per beat, stream posted writes and completions of 4 to 256 bytes, both builds | no beat refused | none refused | `make test-rx_stream-rate` |
| Stall per key-set switch, lock and unlock under full traffic in both directions, 8 of each | 0 cycles on `m_tx` and on `s_rx` | at most 2 | `make test-top-perf-events` |
| Receive release of posted writes, every size from 4 to 256 bytes | 23 cycles | at most 24 | `make test-top-rx-latency` |
| Receive release of completions of 64 to 256 bytes | 23 cycles (large build); the small build was not run after the release change | at most 24 | `make test-top-rx-latency`, `make test-top-rx-latency-small` |
| Transmit, last W beat to first TLP beat | within 30 cycles on every write the test times | at most 30 | `make test-top-dma-clear` |
| No new request at `m_tx` from 8 cycles after a locked-field write, no R data after it | held for a write of each of six filter classes (checker assertions) | | `make test-top-fence-write` |
| MSI-X requests at full rate on `s_msix` | 600 requests, every MWr counted against the model | none lost | `make test-top-msix-burst` |
| Parser and router, last beat in to last beat out | 4 cycles | | `make test-rx_router` |
| Locked-field write, last beat to ERROR event | 3 cycles | | `make test-rx_router` |
| Key load, handshake to key valid | 58 cycles | at most 200 | `make test-key_store` |
| DMA release, last verdict to first R beat | 4 cycles | | `make test-dma` |
| Interleaved 64-byte completions | one row a cycle | full rate | `make test-dma` |
| Line and branch coverage, total | 99.2% of lines, 99.4% of branches (132 runs merged; failing runs write no coverage) | at least 90% each | `make coverage` |
| Cover points of the test plan | 109 of 146 hit, 37 waived | every point hit | `make coverage` |
| `make ci` wall time, clean clone, 8 cores | 50 minutes | 30 minutes | `.ci/run` |
| Mutants | 30 rows: 29 killed, 1 waived as equivalent | at most 2 waived | `make mutants` |
| Protocol models | both pass (1.0 and 1.8 million states) | | `make model` |

The synthesis figures below are the worst setup slack of the layout estimate
at 2,083 ps and the slow corner, from `make synth`. The target is a margin of
100 ps for placement. They were not repeated after the latest changes to
spk_rx_router (split in three, and a completion held for one cycle after a
locked-field write), spk_dma (two completion buffer writes per cycle),
spk_mmio (split in four), spk_cfg and spk_tdi (the fast fence of a
function-level reset), so the figures of those units and of spk_top predate
this release's RTL.

| Design | Estimate (ps) | Cells | Macros | Worst path |
|---|---|---|---|---|
| spk_gcm | -24 | 706,284 | 46 | GHASH take count to the input ready |
| spk_key_store | +117 | 55,093 | 92 | key load round |
| spk_rx_parser | +133 | 9,469 | 0 | header check |
| spk_rx_router | +45 | 17,755 | 0 | function select to the error completion queue |
| spk_rx_stream | +2 | 67,998 | 34 | input skid register to the open tag |
| spk_tx_stream | +114 | 107,147 | 26 | descriptor bank select to the packer's beat register |
| spk_dma | +21 | 78,618 | 8 | completion tag to the lower address table |
| spk_mmio | +8 | 24,215 | 0 | read queue function to the burst count |
| spk_cfg | +12 | 15,137 | 1 | write data to the filter decision |
| spk_tdi | +380 | 10,442 | 0 | FLR event to the fence |
| spk_apb | +804 | 2,321 | 0 | address decode |
| spk_msix_err | +65 | 92,247 | 12 | VF count to the pending candidate pick |
| spk_doe | +1,075 | 944 | 8 | mailbox address |
| spk_top, large build | -139 | 1,826,661 | 269 | MSI-X pending candidate pick |

`make pnr` lays out three designs with the stock OpenROAD flow at 2,083 ps
and the WC and BC corners, and proves each routed netlist equal to its RTL.
spk_key_store is laid out whole at the large build's sizes. The GCM is laid
out as one AES-256 lane of its keystream (spk_gcm_keystream with one lane),
because the whole spk_gcm has 706,284 cells. The rest is spk_top of the small
build with its two GCMs and its key store as black boxes, which is not laid
out yet, so `make pnr` fails. The layout constraints time the ports against a
virtual copy of the clock that follows the clock tree's arrival at the
registers.

| Layout | Cells (repair buffers) | Macros | Area (µm², utilisation) | Routed, DRC | WC setup / hold (ps) | BC setup / hold (ps) | Equivalence | Measured by |
|---|---|---|---|---|---|---|---|---|
| spk_key_store | 96,722 (35,571) | 92 | 43,627 (32.8%) | yes, 0 | +258.5 / +17.0 | +799.0 / +5.3 | equal | `make pnr-key_store` |
| GCM, one lane | 150,889 (47,401) | 0 | 15,292 (62.1%) | yes, 0 | +368.0 / +19.6 | +745.8 / +6.5 | equal | `make pnr-gcm` |
| spk_top, small build | not laid out | | | | | | | `make pnr-top_small` |

`make formal` gave the results below. Each proof runs at two functions, two
streams and a 4-bit counter, and a bounded proof holds to the depth given. The
MSI-X unit's two transmit sources are held idle in the transmit proofs.

| Property | Result | Depth |
|---|---|---|
| A locked field never changes while its interface is CONFIG_LOCKED or RUN | proved | unbounded |
| No TLP of a bound function leaves unencrypted | bounded | 18 |
| No byte of a TLP that failed its tag reaches AXI | bounded | 12 |
| No key and counter pair transmits twice | bounded | 15 |
| Every read tag retires exactly once | bounded, with `link_reset` free | 42 |

## Known issues

Each line below is a failing test, a missed target, a weakness or a feature
not yet built, with its reason. The failing tests stay in `make test` and are
listed in `dv/known_failures.txt`, so they are reported without failing
continuous integration.

Failing tests:

- `test-top-rx-latency-small`: completions were released 26 to 28 cycles
  after their last beat, against 24. The large build now releases them in 23
  cycles, since the first R beat leaves in the cycle after the last verdict,
  and the small build has not been run since that change. Posted writes meet
  the limit.
- `test-top-perf-posted`: 85.5% of receive beats are idle, because the 64-bit
  MMIO master drains 8 bytes a cycle while posted writes arrive at 51
  (specification section 12.3). The transmit half of the test meets its target.
- `make test-mmio` with seed 13 of the link reset case in the small build
  (not a seed that `make test` runs) fails the testbench's own check that an
  error completion was seen, because the case draws only two to four UR
  requests a run.

Missed targets:

- Receive at full rate: a beat whose two TLPs both end in it, which only a
  clear TLP of at most eight DWs in segment 1 can do, still takes two cycles,
  because the verdict takes one end record per GCM beat. So does a beat whose
  segment 1 holds the head of a clear completion that fills a row, or whose
  first frame is cut short (specification section 12.4). Stream traffic is
  taken at one beat per cycle.
- Synthesis: spk_gcm misses 2,083 ps by 24 ps and the whole `spk_top` by
  139 ps, after two attempts each. spk_rx_router, spk_rx_stream, spk_dma,
  spk_mmio, spk_cfg and spk_msix_err meet the clock with less than the 100 ps
  margin.
- `make pnr` fails, because the small top is not laid out. Its synthesis with
  the GCMs and the key store left as black boxes gives 218,772 cells, and the
  layout flow has no abstracts of the black boxes. The GCM is laid out as one
  AES-256 lane of its keystream, not whole. The gate-level steps (one
  top-level test on the synthesized netlist, and reset from X) are not built.
- `make ci` took 50 minutes in a clean clone on this 8-core machine, against
  the half hour aimed at. The two top-level coverage simulators build one
  after the other, and each spends most of its time compiling the
  testbench's test dispatch, which becomes one coroutine.

Cover points not hit (each listed with its reason in
`dv/coverage/cover_waivers.txt`):

- Two TLP starts in one beat with a completion first or second, a Cpl
  without data, CRS and poisoned completions, messages and unsupported
  request types on receive (no test sends them).
- Posted and non-posted data credits held at their limits, and two TLP starts
  in one transmit beat.
- SLVERR and DECERR read responses on `m_mmio` (the testbench's MMIO slave
  answers OKAY), and DMA bursts of more than 64 beats.
- `link_reset` inside a received TLP, and a TLP, DMA request or interrupt
  request offered in the first cycle after `rst`, and a TLP or interrupt
  request in the first cycle after `link_reset`.
- Firmware commands with a bad argument, on a bad stream, with an invalid key
  or while busy, a counter mismatch seen in STREAM_STATUS, a refused key load,
  write filter outcomes of the ignore and error classes seen through
  IF_STATUS, DOE Data Object Ready and Error seen by firmware, an APB error
  response and `irq`.

Weaknesses found by tests, probes or reading the design:

- A transmit TLP whose message waits for the GCM while its key set is
  reloaded or zeroized can be encrypted with the new or zero rows, because
  the key store's row wave can be granted while the message waits. No test
  shows it. Holding the grant while a message waits would close it, and the
  key store checker would then have to accept reads of a key whose valid bit
  cleared after its message was first offered.
- The transmit stage takes a stream's key set when the arbiter hands the TLP
  over, and its counter is assigned only when the message is first offered to
  the GCM. A TLP that waits in the stage across a KEYSET command is sent under
  the old set, and a later load of the old set then fails the stream.
  Section 3.4 does not say which set such a TLP uses.
- On the receive side a descriptor can read its key before a load of that key
  has finished. If the key becomes valid before the lookup, the TLP fails its
  tag and the stream fails.
- The reference model does not yet follow the latest completion rules of
  section 8 (CRS as an unexpected completion, a reserved status as UR, CplLk
  logged in the function its requester ID names, the one-cycle hold of a
  completion after a locked-field write), so no top-level test sends such
  completions.
- Section 8.2 does not say when the tag of a read failed at the read
  completion boundary retires, so `test-top-cpl-split` never sends the rest
  of such a read.
- A failing run writes no coverage file, so its coverage is not counted.
- The proof of every read tag retiring, and the proof of no key and counter
  pair transmitting twice, did not decide by induction within their limits,
  so only their bounded tasks run.
- A request whose first beat was offered at `m_tx` before the fence can still
  be taken after the 8-cycle limit while the controller holds ready low,
  because a held beat never changes (section 6.3 says so).
- The reference model applies LOCK, STOP and UNLOCK when they are issued
  rather than when their wait ends, and corrects only the protection of the
  UR completions it expects during the wait.
- The mutant runner follows a row to its line by number and text, so a row
  whose line moved onto an identical line elsewhere must be followed by hand.
- `spk_top.v` is long because it is wiring. `spk_tdi.v`, `spk_gcm.v`,
  `spk_tx_stream.v` and `spk_dma_tags.v` hold more than 600 lines and are not
  yet split.
