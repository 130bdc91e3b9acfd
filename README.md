# Spica-EP

Spica-EP is the PCIe endpoint transaction layer of a confidential-computing
inference card. It serves one physical function and up to 63 virtual
functions, each an assignable trusted device interface with a
hardware-enforced lock state, and carries their trusted traffic on selective
streams protected by AES-256-GCM. Firmware binds each function to a stream,
locks its configuration and starts it. A host write that changes a locked
field sends the function to ERROR, which fences it and scrubs its accelerator
state.

The design is Verilog-2005 RTL with SystemVerilog testbenches. The
specification is [doc/interface.rst](doc/interface.rst), and the design
review is [doc/design_review.rst](doc/design_review.rst). Software sees the
block through [sw/include/spk_regs.h](sw/include/spk_regs.h).

## Block diagram

```
                +------------------------------- spk_top -------------------------------+
 RX TLP stream  |  rx_parser -> rx_router -> rx_stream --(P, NP)--> mmio -----------------+--> m_mmio AXI4 (64)
 -------------->|                  |  |         |  ^                                     |
 credit return  |                  |  |         |  +-- gcm (rx) <- key_store -> gcm (tx)  |
 <--------------|                  |  |         +--(CPL rows)--> dma ---------------------+<-> s_dma AXI4 (512)
 TX TLP stream  |                  |  +-> cfg <-> tdi                                    |
 <--------------|  tx_stream <-----+----- UR completions, cfg and mmio completions       |
 credit limits  |     ^  P/NP/CPL queues <------------ dma (MWr, MRd)                    |
 -------------->|  apb (registers, key load, commands) <-- s_apb, irq                   |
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

Both builds come from one source. `rtl/spk_top_large.f` and
`rtl/spk_top_small.f` are their file lists.

## Running

The test command is `make ci`, which runs `make lint`, `make elab`,
`make mutants` and `make test` in that order. `.ci/run` installs the Python
packages of `requirements.txt` and calls it.

| Target | What it runs |
|---|---|
| `make lint` | Lint of both builds with Verilator `-Wall` and slang |
| `make elab` | Structural lint of both builds by the synthesis tool (no latch, loop, undriven or multiply driven net) |
| `make test` | Unit and top-level tests on fixed seeds with assertions on |
| `make mutants` | Mutants of the units whose tests pass |
| `make model` | Protocol models, outside continuous integration |

The tools and their versions are listed in [tools/README.rst](tools/README.rst).

## Measured results

The figures below were measured by the make target named with each. Unit
figures come from the unit testbenches, some with a behavioural model of a
neighbouring unit, as noted.

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Unit tests, both builds | every unit test passes | all pass | `make test` |
| GCM datapath, 256-byte messages back to back | one message every 5.00 cycles, no bubble | every 5 cycles | `make test-gcm` |
| GCM datapath latency, input beat to output beat | 15 cycles | | `make test-gcm` |
| Transmit idle beats, 20,000 256-byte posted writes | 0 of 100,000 (behavioural GCM) | at most 5% | `make test-tx_stream` |
| Transmit share, enqueue to first beat at `m_tx` | 24 cycles (behavioural GCM) | | `make test-tx_stream` |
| Key-set switch under full traffic | no idle beat, nothing dropped | at most 2 cycles | `make test-tx_stream` |
| Parser and router, last beat in to last beat out | 4 cycles | | `make test-rx_router` |
| Locked-field write, last beat to ERROR event | 3 cycles | | `make test-rx_router` |
| Key load, handshake to key valid | 58 cycles | at most 200 | `make test-key_store` |
| DMA release, last verdict to first R beat | 4 cycles | | `make test-dma` |
| Interleaved 64-byte completions | one row a cycle | full rate | `make test-dma` |
| Receive release, last beat to first AXI beat | 25 to 27 cycles over 8 TLPs | at most 24 | `make test-top-stream` |
| Transmit, last W beat to first TLP beat | 7 to 28 cycles over 18 writes | at most 30 | `make test-top-dma-clear` |
| Mutants | 26 rows, all caught but one waived as equivalent | | `make mutants` |
| Synthesis, worst setup estimate at 2,083 ps, slow corner | spk_gcm -256 ps on the current RTL; the other units met it on an earlier RTL, except spk_rx_stream, which was not synthesized then | 0 or more | `make synth` |
| Protocol models | both pass (1.0 and 1.8 million states) | | `make model` |

The proofs of `make formal` (outside continuous integration) give: locked
field, proved; every read tag retires at most once, proved; no TLP of a bound
function leaves unencrypted, bounded to depth 18; no byte of a TLP that failed
its tag reaches AXI, bounded to depth 12; no key and counter pair transmits
twice, bounded to depth 18.

## Known issues

Each line below is a failing test, a missed target or a feature not yet
built, with its reason. The failing tests stay in `make test` and are listed in
`dv/known_failures.txt`, so they are reported without failing continuous
integration.

- Top-level tests: `test-top-enum`, `-lock-drain`, `-forge`, `-special`,
  `-counter-max`, `-model` and `-enum-sim` pass. The others fail:
  - `test-top-mmio-clear`, `-mmio-small`: spk_mmio drops `m_mmio_rready` while
    its assembly buffer waits for the completion queue, against section 2.6 of
    the specification.
  - `test-top-stream`, `-stream-small`, `-stream-sim`, `-dma-clear`: some DMA
    reads are never answered and end in SLVERR at the completion timeout. The
    cause (router lookup or tag table) is not found yet.
  - `test-top-reset`, `-link-reset`: a request sent in the first cycles after
    a reset gets no completion.
  - `test-top-review`: the reference model keeps a VF's stream assignment
    across a PF reset, and in the zeroize segment it drops the keys before the
    command reaches the design and is not told of the transmit stream failure
    that follows, so it waits for traffic that the fence discards.
  - `test-top-credits`, `-random`, `-random-2`: do not finish, with the faults
    above.
  - The cases that do not finish stop at 60,000 cycles to bound the run time.
    Each gets back the limit it needs once it passes.
- Receive release is 25 to 27 cycles against 24 (`make test-top-stream`),
  after two attempts (GCM latency cut from 17 to 15 cycles, receive tag
  hashed at the GCM input). The receive stream engine still presents the GCM
  descriptor with the TLP's first beat, not ahead of it.
- The GCM input stage misses 480 MHz by 256 ps in the synthesis estimate
  (`make synth-spk_gcm`, path from `sop_count_reg` to `ready_old_reg`). No
  attempt at this path has been made yet.
- The receive half of the 5% idle-beat target cannot be met with the 64-bit
  MMIO master (specification section 12.3), and no top-level performance test
  over 20,000 TLPs exists yet in either direction.
- Locking and unlocking a function under full traffic is not measured.
- No top-level test covers a function-level reset with reads outstanding whose
  completions arrive after the function is reassigned.
- The MSI-X and error unit and the DOE mailbox are not built. The MSI-X
  request port holds `s_msix_ready` low, MSI-X table and PBA accesses get UR
  or are dropped, AER and DOE are absent from the capability list, and errors
  are not logged.
- `link_reset` resets spk_mmio and spk_dma as `rst` does, so AXI transactions
  open at that moment are abandoned.
- Some arrays above 4,096 bits stay in flops because they are read and
  written in one cycle: the counter tables of both stream engines, the DMA tag
  table and the GCM message slots.
- A request whose first beat was offered at `m_tx` before the fence can still
  be taken after the 8-cycle limit while the controller holds ready low,
  because a held beat never changes.
- The reference model keeps the VFs' stream assignments when a PF reset or a
  VF Enable clear takes effect, while the specification (section 7.3) and the
  RTL end them, so the top-level tests disagree on IF_STATUS of such a VF.
- Coverage is not measured yet, and the proofs are not part of continuous
  integration.
- `make pnr` does not exist yet. Synthesis of the whole `spk_top` has only run
  on an earlier RTL.
