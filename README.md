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

This is release 1.0. It has every feature of the requirements, and no
data corruption or hang is known. `make pnr` passes, with the small build
laid out unit by unit. The targets that it misses are listed under known
issues with their best figures, among them the layout of the whole small
top on its three blocks, which misses the clock.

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
| `make lint` | Lint of both builds as Verilog-2005 with Verilator `-Wall` and slang |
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
| Top-level tests | 127 top-level test targets, both builds and both simulators; all pass except the receive idle result of test-top-perf-posted, listed under known issues | all pass | `make test` |
| GCM datapath, 256-byte messages back to back | one message every 5.00 cycles, no bubble | every 5 cycles | `make test-gcm` |
| GCM datapath latency, input beat to output beat | 15 cycles | | `make test-gcm` |
| Transmit idle beats, 20,000 256-byte posted writes on 16 streams | 0.00% of 100,000 beats | at most 5% | `make test-top-perf-posted` |
| Receive idle beats, 20,000 256-byte posted writes on 16 streams | 85.49% of 688,950 cycles | at most 5% | `make test-top-perf-posted` |
| Receive idle beats, 20,000 256-byte stream completions | 0.00% of 100,000 beats | at most 5% | `make test-top-perf-cpl` |
| Receive stream engine at full rate with two starts per beat, stream posted writes and completions of 4 to 256 bytes, both builds | no beat refused | none refused | `make test-rx_stream-rate` |
| Mixed receive traffic of 4 to 256 bytes, clear and on streams, two starts per beat in every order | 42 of 2,652 beats refused within the credits, each the one extra cycle of a beat with two completion starts (the known limit of specification section 12.3), no other beat refused | none refused | `make test-top-rx-mixed` |
| Non-posted drain, 20,226 non-posted TLPs (3,426 MMIO reads of every length and 16,800 configuration writes), the mixed part against a slow MMIO target that keeps the non-posted credits exhausted in 99.1% of its cycles | all 16 header and 16 data credits returned when the traffic drains (small build: 16 and 8) | every credit returned | `make test-top-np-drain`, `make test-top-np-drain-small` |
| GCM tag after the last output beat, small receive build, two short TLPs ending in one beat | at most 4 cycles, including the seed that drew 5 before the GHASH backlog limit was lowered | at most 4 | `make test-gcm` |
| `link_reset` inside a burst of seven stream TLPs, at every depth of the receive GCM, then re-keying and traffic on every stream | every TLP after the reset verified and reached AXI, no function left RUN (large: 93 offsets, small: 100) | none lost | `make test-top-link-reset-burst`, `make test-top-link-reset-burst-small` |
| Stall per key-set switch, lock and unlock under full traffic in both directions, 8 of each, with a CfgRd0 of the locked function at a different cycle of each lock and unlock | 0 cycles for each key-set switch, and for lock and unlock 0 on `m_tx` and 0 on `s_rx` beyond the read's own cost of 1 | at most 2 | `make test-top-perf-events` |
| Stall of LOCK and UNLOCK of a VF with a CfgRd0 of that VF taken at each cycle from the CMD write to past the command's end, under stream completions in every cycle, beyond the read's own cost with no command | 0 cycles for LOCK and UNLOCK in both builds, since a configuration read is never held | at most 2 | `make test-top-hold-stall`, `make test-top-hold-stall-small` |
| Stall of LOCK, STOP, UNLOCK from CONFIG_LOCKED and UNLOCK from ERROR with a CfgRd, an allowed and a locked-field CfgWr, an MRd or an MWr of the function at each offset, alone, in pairs and behind a CfgRd of another VF, beyond the same requests with no command | 2 cycles at most for every command, both builds | at most 2 | `make test-top-hold-sweep`, `make test-top-hold-sweep-small` |
| Stall and end of LOCK, STOP, UNLOCK from CONFIG_LOCKED and UNLOCK from ERROR of a VF that the host reads steadily under stream completions in every cycle: one CfgRd0 at 2 below to 2 above its round trip, two back to back or one of VF 3 then one of VF 2 every 39 to 41 cycles, and reads after gaps of 4 to 8 cycles, the CMD write at 5 phases of each period | stall 0 beyond the same reads with no command; LOCK ends within 14 cycles of the CMD write, STOP and UNLOCK from CONFIG_LOCKED within 37 (5 after the scrub ends), UNLOCK from ERROR within 6; both builds | stall at most 2, LOCK within 32 | `make test-top-hold-steady`, `make test-top-hold-steady-small` |
| LOCK, UNLOCK, STOP, and STREAM_OFF with the VF in ERROR, while the host reads the VF every 3 to 8 cycles with up to 16 open, with another function idle or at full rate | LOCK ends within 14 cycles of the CMD write and the others within 74; every read answered once with its data and Successful Completion, none as CA; both builds | LOCK within 32 | `make test-top-cfg-bind`, `make test-top-cfg-bind-small` |
| Receive release, stream posted writes of every size from 4 to 256 bytes, stream MMIO reads of 4 to 256 bytes and completions of one to four beats, every start | at most 24 cycles: 288 of 292 cases in 23, and 4 in 24 (a 64-byte completion that starts in segment 1) | at most 24 | `make test-top-rx-latency` |
| Receive release, small build, the same cases with completions of one to eight beats | 23 cycles in all 194 cases | at most 24 | `make test-top-rx-latency-small` |
| Transmit, last W beat to first TLP beat | within 30 cycles on every write the test times | at most 30 | `make test-top-dma-clear` |
| No new request at `m_tx` from 8 cycles after a locked-field write, no R data after it | held for a write of each of six filter classes (checker assertions) | | `make test-top-fence-write` |
| MSI-X requests at full rate on `s_msix` | 600 requests, every MWr counted against the model | none lost | `make test-top-msix-burst` |
| MSI-X pick with every vector of every function pending | at most 63 messages of other functions between two of one function, PF and VF 63 alternate | FUNC_N - 1 | `make test-msix-err` |
| Parser and router, last beat in to last beat out | 4 cycles | | `make test-rx_router` |
| Locked-field write, last beat to ERROR event | 3 cycles | | `make test-rx_router` |
| Key load, handshake to key valid | 58 cycles | at most 200 | `make test-key_store` |
| DMA release, last verdict to first R beat | 1 cycle | | `make test-dma` |
| Line and branch coverage, total | 99.4% of lines (1,231 of 1,238), 99.4% of branches (2,287 of 2,300), failing runs writing no coverage | at least 90% each | `make coverage` |
| Cover points of the test plan | 150 of 150 hit, none waived | every point hit | `make coverage` |
| `make ci` wall time, clean clone, 8 cores | 4,984 s (83 minutes), the mutants and proofs running beside the tests on an otherwise idle machine, the top-level coverage builds taking 2,695 and 2,665 s of it; 1,099 s for release 1.0 | 30 minutes | `.ci/run` |
| Top-level simulator build, large build without coverage | 9 minutes 22 seconds and 3.0 GB at most, on a loaded machine, where the build of the previous release took 24 minutes and 8.2 GB, since each group of tests compiles as a function of its own | | `make build/top/large/Vtb` |
| Mutants | 30 rows: 29 killed, 1 waived (row 37, which hangs in zero simulated time) | at most 2 waived | `make mutants` |
| Protocol models | both pass (1.0 and 1.8 million states), not rerun | | `make model` |

The synthesis figures below are the worst setup slack of the layout estimate
at 2,083 ps and the slow corner. Each unit was synthesized by its own
`make synth-<unit>` target (`make synth-units` runs them all) and spk_top by
`make synth-top`. The target is a margin of 100 ps for placement. Synthesis
is constrained with that margin: it raises the setup uncertainty of 50 ps by
`SYN_MARGIN` (100 ps), so it builds for a clock 100 ps shorter, while the
clock period and the layout constraints stay as they are. Each figure is
given at the plain constraint (the reported slack plus the margin), so a
design at +100 ps or more met the shortened clock. The worst path is the
first path of the layout estimate, which is the path the slack belongs to.
Synthesis trades spare time for area, so most figures sit just above
+100 ps.

spk_rx_router, spk_tx_stream, spk_cfg and spk_top were synthesized on the
final RTL. The RTL of every other unit is the same as when its figure was
measured. Every unit and the top meet the target. spk_key_store sits
closest to it, at +103 ps. spk_top's worst path
runs from the write pointer of the transmit engine's output FIFO to the
start flags of the register copy of the queue head that the fence decision
reads (design review section 5, row 16). `make synth-top` took 424 s on a
loaded machine.

The figures of each unit and of the top are listed below.

| Design | Slack at 2,083 ps (ps) | Cells | Macros | Worst path | Measured by |
|---|---|---|---|---|---|
| spk_gcm | +162 | 727,426 | 46 | GHASH schedule line to the GHASH sum | `make synth-spk_gcm` |
| spk_key_store | +103 | 58,441 | 92 | key load state register to the wide register | `make synth-spk_key_store` |
| spk_rx_parser | +132 | 9,455 | 0 | receive data input to the malformed flag register | `make synth-spk_rx_parser` |
| spk_rx_router | +133 | 19,444 | 0 | receive header input through the first-stage hold to the stage-1 header register | `make synth-spk_rx_router` |
| spk_rx_stream | +132 | 111,314 | 42 | start flag input to the open tag of the beat decode | `make synth-spk_rx_stream` |
| spk_tx_stream | +171 | 110,364 | 26 | output FIFO write pointer to the register copy of the queue head | `make synth-spk_tx_stream` |
| spk_dma | +133 | 93,314 | 16 | completion verdict tag input to the R FIFO count of the release logic | `make synth-spk_dma` |
| spk_mmio | +138 | 40,793 | 0 | fence input to the completion assembly register | `make synth-spk_mmio` |
| spk_cfg | +127 | 15,811 | 1 | write register number through the write filter to the write decision, port to port | `make synth-spk_cfg` |
| spk_tdi | +334 | 11,678 | 0 | reset ready input to the fence register | `make synth-spk_tdi` |
| spk_apb | +629 | 2,339 | 0 | APB address to the key counter register | `make synth-spk_apb` |
| spk_msix_err | +131 | 99,791 | 12 | MSI-X function input to the data RAM of the table | `make synth-spk_msix_err` |
| spk_doe | +1,059 | 912 | 8 | firmware address to the read mailbox RAM address | `make synth-spk_doe` |
| spk_top, large build | +158 | 1,963,327 | 289 | transmit output FIFO write pointer to the start flags of the queue head copy | `make synth-top` |

`make pnr` lays out the designs below with the stock OpenROAD flow at
2,083 ps and the WC and BC corners, and proves each routed netlist equal to
its RTL. spk_key_store is laid out whole at the large build's sizes. spk_gcm
is laid out whole at the small build's size (two lanes), once for each
direction, because the receive GCM hashes its input two cycles early. Its
AES rounds and multiplier parts are kept as modules through synthesis and
layout, so the equivalence checker proves each of them once and the rest of
the GCM with them as boxes, in two steps (RTL to synthesized netlist, then
synthesized to routed netlist). The small key store and both GCMs are the
blocks of the small build. They are routed up to M6, with their key ports
on the sides that face each other in the small top, in bit order, so that
the wires between them run straight. The RAM wrappers map an array of 4,096
bits or more to a macro, so the small key store's 46 arrays of 128 by 32
bits are 138 RAM macros.

The rest of the small build is laid out unit by unit, from the same
configuration and constraints: spk_rx_parser, spk_rx_router, spk_rx_stream,
spk_tx_stream, spk_dma, spk_mmio, spk_cfg, spk_tdi, spk_apb, spk_msix_err
and spk_doe, each synthesized alone with the small build's defines, which
give it the parameters that the small top gives it. This way was taken
because the whole small top on the abstracts of its three blocks misses the
clock by about 1,100 ps after two attempts (known issues). spk_top's own
glue, 115 cells, is synthesized with every unit and block as a box and
proved equal to its RTL, and is not laid out. The layout constraints time
the ports against a virtual copy of the clock that follows the clock tree's
arrival at the registers, with separate minimum and maximum delays on every
port. Every layout below was first made from an empty build folder, on a
shared machine that also ran simulations. After the last RTL change, which
touched only spk_rx_router, spk_tx_stream and spk_cfg and no port, `make pnr`
was run again in that folder with its default jobs. It synthesized those
three units and the glue again, laid out and proved the three units, found
every other layout up to date with its unchanged RTL, ran the gate-level
checks and passed. The figures below are from the latest run of each
layout. The layout time is that of the router's flow alone, and it grows
with the load of the machine.

The layouts and their figures are listed below.

| Layout | Cells (repair buffers) | Macros | Area (µm², utilisation) | Routed, DRC | WC setup / hold (ps) | BC setup / hold (ps) | Equivalence | Layout time | Measured by |
|---|---|---|---|---|---|---|---|---|---|
| spk_key_store, large build | 109,975 (48,012) | 92 | 45,269 in a 133,708 core (33.9%) | yes, 0 | +255.3 / +40.8 | +647.5 / +9.3 | equal | 523 s | `make pnr-key_store` |
| spk_gcm, small build, transmit | 680,693 (140,663) | 46 | 80,891 in a 145,777 core (55.5%) | yes, 0 | +149.5 / +40.3 | +514.6 / +9.6 | equal, unit by unit | 2,936 s | `make pnr-gcm` |
| spk_gcm, small build, receive | 702,163 (162,039) | 46 | 82,622 in a 145,777 core (56.7%) | yes, 0 | +111.6 / +29.8 | +514.2 / +6.8 | equal, unit by unit | 4,003 s | `make pnr-gcm_rx` |
| spk_key_store, small build | 104,364 (43,751) | 138 | 20,775 in a 80,094 core (25.9%) | yes, 0 | +156.7 / +57.4 | +562.7 / +4.2 | equal | 897 s | `make pnr-key_store_small` |
| spk_rx_parser, small build | 12,248 (7,045) | 0 | 1,343 in a 2,986 core (45.0%) | yes, 0 | +473.8 / +36.6 | +1,004.9 / +16.8 | equal | 125 s | `make pnr-rx_parser` |
| spk_rx_router, small build | 23,226 (13,405) | 0 | 2,689 in a 5,843 core (46.0%) | yes, 0 | +235.7 / +33.8 | +696.6 / +18.6 | equal | 182 s | `make pnr-rx_router` |
| spk_rx_stream, small build | 171,162 (86,343) | 31 | 25,139 in a 166,506 core (15.1%) | yes, 0 | +157.8 / +27.2 | +615.6 / +6.2 | equal | 1,221 s | `make pnr-rx_stream` |
| spk_tx_stream, small build | 163,802 (77,074) | 14 | 27,196 in a 79,517 core (34.2%) | yes, 0 | +94.6 / +17.6 | +573.1 / +14.9 | equal | 727 s | `make pnr-tx_stream` |
| spk_dma, small build | 69,157 (35,983) | 20 | 14,427 in a 44,478 core (32.4%) | yes, 0 | +130.9 / +24.4 | +602.5 / +16.2 | equal | 490 s | `make pnr-dma` |
| spk_mmio, small build | 77,348 (36,822) | 0 | 9,294 in a 23,387 core (39.7%) | yes, 0 | +209.6 / +37.4 | +658.8 / +13.4 | equal | 467 s | `make pnr-mmio` |
| spk_cfg, small build | 11,491 (5,122) | 1 | 2,829 in a 9,364 core (30.2%) | yes, 0 | +246.6 / +76.5 | +684.7 / +16.7 | equal | 121 s | `make pnr-cfg` |
| spk_tdi, small build | 4,111 (1,397) | 0 | 452 in a 1,280 core (35.3%) | yes, 0 | +678.1 / +31.4 | +927.0 / +19.2 | equal | 184 s | `make pnr-tdi` |
| spk_apb, small build | 4,503 (2,658) | 0 | 487 in a 1,024 core (47.6%) | yes, 0 | +759.4 / +31.7 | +961.2 / +18.6 | equal | 91 s | `make pnr-apb` |
| spk_msix_err, small build | 48,295 (20,106) | 3 | 6,821 in a 20,262 core (33.7%) | yes, 0 | +537.9 / +40.0 | +827.4 / +16.0 | equal | 987 s | `make pnr-msix_err` |
| spk_doe, small build | 2,148 (1,191) | 8 | 3,132 in a 11,728 core (26.7%) | yes, 0 | +667.4 / +32.6 | +1,116.7 / +15.5 | equal | 85 s | `make pnr-doe` |

The gate-level checks run the netlists that were laid out, joined by the
glue netlist of the small top, in the event simulator from unknown register
values, with the platform's cell models and the RAM macro models.

| Check | Netlist | Result | Measured by |
|---|---|---|---|
| top-stream-small sequence, seed 14 | glue of the small top (115 cells) with the netlists of the 11 units, GCMs and key store as RTL | 6,412 checks passed, 0 failed, in 3,485 cycles | `make test-top-stream-gate` |
| Reset from unknown register values, then 200 idle cycles | glue with the netlists of the 11 units, both GCMs and the small key store | every control output known | `make test-top-reset-gate` |

`make formal` gave the results below. Each proof runs at two functions, two
streams and a 4-bit counter, and a bounded proof holds to the depth given. The
MSI-X unit's two transmit sources are held idle in the transmit proofs. The
proofs of counter-once and tag-retire close by induction with strengthening
invariants of the counter table and of the tag table asserted in their
harnesses. Times are from the `make ci` run above, where the proofs ran
beside the tests and the mutants.

| Property | Result | Depth |
|---|---|---|
| A locked field never changes while its interface is CONFIG_LOCKED or RUN | pass, 24 s | unbounded |
| No TLP of a bound function leaves unencrypted | pass, 214 s | 18 |
| No byte of a TLP that failed its tag reaches AXI | pass, 110 s | 12 |
| No key and counter pair transmits twice | pass, 56 s | unbounded (k-induction) |
| Every read tag retires exactly once | pass, 15 s | unbounded |

## Known issues

Each line below is a failing test, a missed target, a weakness or a feature
not yet built, with its reason. The failing tests stay in `make test` and are
listed in `dv/known_failures.txt`, so they are reported without failing
continuous integration.

Failing tests:

- top-perf-posted-rx-idle, a result of test-top-perf-posted: `s_rx` shows
  85.49% idle beats with 256-byte posted writes, against 5%, as the missed
  target below explains. The other results of that run, the transmit figure
  (0.00% idle on `m_tx`) among them, fail continuous integration when they
  fail.

Missed targets:

- Receive at full rate with two starts per beat, after two attempts: a beat
  in which two completions start costs one extra cycle, because the router
  looks up one completion a cycle in the DMA tag table. Such a beat needs a
  completion without data or an unexpected one in segment 0, so the limit is
  kept and written into specification section 12.3 (test-top-rx-mixed:
  42 extra cycles for its 42 such beats of 2,652). A beat whose segment 1
  holds a stream TLP or a clear TLP with completion data beside the end of
  another TLP, a clear completion head in segment 1 that fills a row, or a
  frame cut short, also takes two cycles (specification section 12.4).
  Stream traffic and the reads of the block's own DMA are taken at one beat
  per cycle.
- Receive idle beats with 256-byte posted writes: 85.49%, because the
  64-bit MMIO master drains 8 bytes a cycle while posted writes arrive at 51
  (specification section 12.3).
- The whole small top, laid out on the abstracts of its two GCMs and its key
  store, misses the clock, after two attempts. The best run (`make
  pnr-top_small`, a 1,024 by 570 µm die with the three blocks in a row and
  the logic and 77 RAM macros above them) placed 231,607 cells, built the
  clock tree and routed globally with 0.2% of the die over capacity, with a
  worst setup slack of −1,093 ps at WC after clock tree synthesis (hold
  met). It was stopped before detailed routing. Two causes were found.
  Paths that pass through a block are slow in its timing model, because
  each block was laid out against port budgets of a fifth of the period:
  the key store's `tx_key_valid` leaves 1,065 ps after its clock pin, and
  the transmit GCM's message inputs reach its key read ports in 660 ps, so
  the path from the key store through the transmit stream engine and the
  GCM back into the key store misses by 820 ps. The clock tree that meets
  the blocks' own trees reaches the registers 830 ps after the clock port
  at WC and about half that at BC, and the port clock, which has one
  latency for both corners, takes that spread from every port path, which
  also filled the output paths with hold buffers. The second attempt left
  the tree unbalanced against the blocks, reached −1,062 ps, and failed
  global routing after 119,555 hold buffers. Closing it needs port budgets
  for the blocks that match the paths through them, and a port clock for
  each corner. The unit layouts of `make pnr` time each unit's ports against
  a fifth of the period on each side, so the paths between units and the
  101 cells of the top's glue are not timed in a layout.
- `make ci` wall time: 83 minutes in the clean run on this RTL, against the
  aim of 30, with no other job on the machine. The two top-level coverage
  builds took about 45 minutes of it, while the mutants' builds shared the
  cores, and top-hold-sweep (21 minutes in the coverage build) is the
  longest test after them (1,232 s).

Weaknesses found by tests, probes or reading the design:

- A clear CfgRd0 in segment 0 of a beat whose segment 1 starts a stream
  completion moves the later completion starts to segment 1, and `s_rx_ready`
  is then low for one cycle with a beat offered, 3 cycles after the read's
  header (test-top-hold-stall and test-top-perf-events measure it as the
  read's own cost).

- A request whose first beat was offered at `m_tx` before the fence can still
  be taken after the 8-cycle limit while the controller holds ready low,
  because a held beat never changes (section 6.3 says so).
- After a fence, the SLVERR beats of the function's open read bursts left
  up to 134 cycles after the fence in the large build and up to 43 in the
  small build (test-top-scrub-orphaned), and the scrub waits for them.
  Section 6.3 gives no bound for this.
- Two TLPs that both carry payload in their first beat never share a transmit
  beat, because the packer reads one payload row a beat (section 9.3).
- The reference model accepts either outcome for DMA requests in the first 64
  cycles after a fence that a received TLP raised, accepts a fenced write cut
  short with zero strobes, and does not time the transmit fence of a stream
  failure, because section 6.3 bounds only fences from configuration writes.
- The reference model treats tags held by a timeout, fence or reset as
  retired once their R beats have left, because it does not time them, so
  the random test allows an UNLOCK after a stream failure to wait up to two
  completion timeouts.
- The reference model checks that LOCK, STOP and UNLOCK end only after the
  DMA transactions, read tags and TLPs that their function had open when the
  command was issued have finished, and that none of those TLPs leaves `m_tx`
  later (section 6.2). It judges the end by the CMD_STATUS poll that first
  sees busy low, which can come a few cycles after the end, so a late TLP
  within those cycles is not caught. A request taken in the few cycles
  between the model's command call and the CMD write is not counted, and
  the part of quiescence that is not seen at the ports (MSI-X table writes
  not yet applied) is not checked.
- A completion with an error status or poison in the first 4 cycles of the
  fence of an Initiate FLR write may be logged or dropped, because the router
  holds only a completion behind a write that causes ERROR (section 8.2). The
  model accepts both for that function's AER status and header log, and then
  follows what the random test reads back. It leaves the function's
  PCI_STATUS and PCI_EXP_DEVSTA error bits unchecked until `rst`.
- The controller model ignores an `m_tx` beat taken at the first edge at
  which `link_reset` is high, because the reset checker allows `m_tx_valid`
  one cycle into a reset, so the TLP that such a beat ends is not checked.
  For 400 cycles after a reset the reference model also lets an unexpected
  clear MWr, MRd or completion pass. A stream TLP under a key loaded before
  `link_reset` is an error from the edge after the one at which the
  testbench raised it.
- The random test checks IRQ_STATUS bit 5, DISCARD_COUNT and the AER status
  and header log of every function at the end of each epoch. It accepts as
  the first error any unmasked error that the function logged since its log
  was last free, because the model does not time the reporting units against
  each other. Only MMIO write errors keep their order, that of their B
  responses. For the CA of a purge or of a read fenced on AXI it accepts the
  header of any non-posted request that the function had open at the fence,
  because which of them the fence reaches depends on timing. Around
  `link_reset` it accepts either outcome for the errors of TLPs whose last
  beat reached `s_rx` less than 256 cycles before it, and an unexpected
  completion in a function with a DMA read open, because the model does not
  time the discard. A function
  bound to a failed stream is read only after its stream is up again,
  because its completions are dropped.
  No random event sends a discard TLP, so DISCARD_COUNT stays zero, and
  IRQ_STATUS bits 0 to 2, 6, 8 and 9, PCI_STATUS and PCI_EXP_DEVSTA are not
  checked by the random test.
- A stream completion with an error status ends its read at its verdict,
  with one mark per tag holding the tag until then. When the first of two
  such completions of one read verifies with the discard bit set, the second
  fails the read without ending it, and the tag waits for the completion
  timeout (section 12.4). No test sends that case.
- When the verdict of a stream completion with an error status arrives, the
  tag table checks its function and stream again but not that the
  completion was taken after the read's MRd, so an early completion on the
  read's stream can still end the read. Only a TLP whose tag verifies on
  that stream can do so.
- The count of completions awaiting their verdicts is sized from the receive
  path's stages (section 12.4) and checked by an assertion in simulation,
  not by a proof. The GCM latency it is derived from is a constant of the DMA
  unit.
- The DMA unit testbench draws its traffic in an order that depends on the
  simulator's process order, so the coverage build and the plain build run
  different traffic on the same seed.
- Mutant 37 (a reversed loop step in the release logic) hangs the DMA unit
  simulation in zero simulated time, which the cycle watchdog cannot see, so
  it is waived and never counted as killed.
- The proofs of no unencrypted TLP of a bound function and of no failed
  byte reaching AXI are bounded (depths 18 and 12).
- A failing run writes no coverage file, so its coverage is not counted.
- `spk_top.v` is long because it is wiring, and so is most of
  `spk_rx_stream.v` (619 lines). `spk_gcm.v` holds 604 lines. Moving more
  out of either would move names that the bound checkers read.
- The reference model takes a failing TLP whose last beat was taken on
  `s_rx` as checked when `link_reset` rises, although its verdict may still
  be on its way, which the specification leaves to timing. Extra seed 8021
  of top-random-block-small meets this case and fails: a forged completion
  taken 18 cycles before `link_reset` gets no verdict, so its stream does not
  fail and its functions enter ERROR with the cause of `link_reset`, where
  the model expects the stream failure (doc/extra_seeds.rst, section 10).
- The reference model logs an unsupported request for an MMIO read of a
  function whose AR was taken before a stream failure fenced it and whose
  DECERR came back after the fence, where section 6.3 turns that response
  into a completer abort. Extra seed 8026 of top-random-block-small meets
  this case and fails (doc/extra_seeds.rst, section 10).
- Extra seeds of the top-level random tests ran once outside continuous
  integration, 80 runs in all: seeds 5001 to 5020 of top-random,
  top-random-small and top-random-events and 6001 to 6020 of top-random-2,
  given in [doc/extra_seeds.rst](doc/extra_seeds.rst). Every run passes with
  this release's model. Four of top-random-events had failed on faults of
  the model, each fixed: seed 5001 refused a DMA write taken before the TLP
  that failed its stream had reached `s_rx`, seeds 5007 and 5011 matched an
  MWr to an earlier write of the same address that a fence had dropped, and
  seed 5015 matched an MRd to an earlier read of the same address that was
  taken while a fence was settling and never left. The random test of the
  whole block ran seeds 7001 to 7020 in the large build and 8001 to 8020 in
  the small one. Their first runs found two faults of the model, both
  fixed: it kept the outcome of a TLP that `link_reset` cut off before its
  last beat, and it held the tag of a failed read after a later error
  completion had ended it. Six seeds failed on a fault of the design,
  now fixed: `link_reset` left STREAM_STATUS Failed and its cause set on a
  stream that had failed before it. Seeds 7009 and 8013 run in
  `make test` as test-top-random-block-4 and test-top-random-block-small-4.
  Seeds 7001 to 7010 of top-random and top-random-small, 20 runs, also
  pass with the model's per-completion ordering, quiescence and
  `link_reset` key checks.
- With the error-log checks, 100 more runs of the five random targets with
  all ten event kinds ran once outside continuous integration, and 95
  passed. The five that failed showed one case, now fixed: a stream
  completion that arrives after `link_reset` for a read of a VF, which no
  longer exists, was logged as PCI_ERR_UNC_IDE_CHECK in that VF instead of
  in the PF. Section 8.5 of the interface specification now names a VF that
  does not exist as no known function, and the error unit logs every AER
  error of such a VF in the PF. The five seeds (7509, 7605, 7215, 7309 and
  7315) pass (section 9 of [doc/extra_seeds.rst](doc/extra_seeds.rst)).
- With the scrub of section 6.3 raised without waiting for orphaned read
  tags, seeds 7021 to 7028 of top-random-block and 8021 to 8036 of
  top-random-block-small ran once outside continuous integration. 22 of the
  24 pass. Seeds 8021 and 8026 fail on the two faults of the model listed
  above, and no run failed an assertion (section 10 of
  [doc/extra_seeds.rst](doc/extra_seeds.rst)).
- The MMIO master clears its queue of error events on `link_reset`, so an
  MMIO read or write error whose R or B beat was taken one or two cycles
  before `link_reset` can go unlogged. Section 11.2 discards the responses of
  transfers still open at the reset but does not say whether an error
  already received may be lost. The reference model accepts either outcome.
- The proof that every read tag retires exactly once leaves the poisoned
  flag of a completion lookup undriven in its harness, and the proof script
  fixes such inputs before it frees the rest, so the proof does not explore
  poisoned completions. Poisoned completions are covered by simulation only.
- LOCK, STOP and UNLOCK wait while host memory requests or configuration
  writes of their own function keep it busy (section 6.2), so such requests
  at a period shorter than their round trip plus 4 cycles delay the command
  without bound. Configuration reads of the function never delay it.
- An `s_msix` request of the function taken in the decision cycle of LOCK,
  STOP or UNLOCK, a DOE interrupt of the PF raised in it, or a register reset
  that becomes due in the cycle before it, spoils the decision after the
  hold has risen (section 6.2). A host request of the function held in that
  cycle then costs one refused `s_rx` cycle beyond the command's own 2, and
  the stall target is not bounded when such requests keep coming in the
  decision cycles.
- During `link_reset`, R beats of a read whose data had all arrived and
  verified may leave with OKAY and data rather than SLVERR.
- The reference model accepts a DMA request of a function either taken or
  refused while a fence that a received TLP raises is still on its way, and
  for a fence from a stream failure that window is not bounded by the
  TLP's arrival.
- In the large build, a beat whose two short TLPs bring seven or eight GHASH
  blocks can still deliver a GCM tag one cycle past the specification's tag
  gap, because the input stage checks the backlog before the beat's own
  blocks are known. A stream TLP carries at least 40 bytes, so a real beat
  brings at most five blocks and no test has drawn such a beat.
- test-top-link-reset-gcm, the large build's sweep of `link_reset` over a
  single stream TLP (1,334,000 cycles), runs only by name, outside
  `make test`, because the burst sweep covers the large build there. Its
  small-build form runs in `make test`.
- The key bank of the key store is reset only by `rst`. A row write granted
  just before `link_reset` can overlap the row reads of a descriptor that
  the GCM takes right after it. Only TLPs whose keys are already zeroized can
  meet it.
- In the gate-level reset check the GCM's unit modules are defined in both
  GCM netlists, and the simulator keeps the last, so the transmit GCM runs
  on the receive GCM's unit netlists. Both come from the same RTL.