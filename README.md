# Isonzo-RDMA transport engine

Isonzo-RDMA is a reliable-transport engine for a 100 Gb/s RDMA and
NVMe-over-fabrics NIC. It sits between the verbs or NVMe engine (the ULP) and
the inline packet-security stage, and carries push and pull transactions for
2,048 connections over separate request and data windows, with selective
ACKs, loss recovery, RNR and completion-in-error, a timer wheel, a calendar
pacer and a delay-based rate-update engine. The RTL is hand-written
SystemVerilog for one clock near 400 MHz on ASAP7.

## Block diagram

```
 ULP requests ───►┌─────────────┐   wakes    ┌──────────────────────┐  TX headers
 ULP answers  ───►│ isz_txn     │───────────►│ isz_tx_sched         │──────────────►
 deliveries,  ◄───│ transactions│            │ lists, pacer, rates  │  (AXIS 256)
 completions      └─────┬───────┘            └──────────┬───────────┘
                        │ acquire / release             │
 RX headers  ┌──────────▼─────────────────────────────────▼────────────┐
 (AXIS 256) ►│ isz_ctx_store: 2 slices, 16-line write-back caches,    │◄─ isz_regs
 isz_rx_proc │ banked SRAM, per-connection locks in arrival order     │   (AXI4-Lite)
             └──────▲──────────────────────▲──────────────────▲───────┘
                    │                      │                  │
             ┌──────┴──────┐  arm/fire ┌───┴────────────┐ ┌───┴──────────┐
             │ isz_loss    │◄─────────►│ isz_timer_wheel│ │ isz_rue and  │
             └─────────────┘           └────────────────┘ │ isz_rate_port│
 pools (isz_pool): descriptors, ITT, TTT, 4 x connections  └──────────────┘
```

## Features

- Push and pull transactions, one packet each, on a data window of 128 PSNs
  and a request window of 32 per connection.
- Ordered and unordered connections, with an append-only held list for
  ordered delivery.
- Coalesced BACK and EACK acknowledgements with data-received,
  data-acknowledged and request bitmaps.
- RNR with attempt numbers, completion-in-error, NACK list and NACK query,
  resync, retransmit limit.
- Context store with a write-back cache in register-file macros, banked SRAM
  and per-connection hazard tracking across six client ports.
- Two-level timer wheel of four timers per connection.
- Rate-update engine with separate fabric and endpoint windows, a generated
  reciprocal table and one Newton step.
- AXI4-Lite registers for connection commands, parameters, counters and an
  error queue with an interrupt.

The documents in `doc/` give the details: `interface.rst` is the
specification of everything seen at the ports, `microarchitecture.rst`
describes the units, `rate_update.rst` the rate arithmetic,
`design_review.rst` the review findings and their tests, `models.rst` the
protocol models and `formal.rst` the proofs of the common parts.

## Building and testing

The test command, which `.ci/run` calls, is

```
make -k lint elab test formal mutants
```

`.ci/run` installs the Python packages it needs (cocotb 2.1, cocotbext-axi,
pytest, pytest-xdist) and the system packages that may be missing. Verilator,
slang, Yosys, SymbiYosys, eqy and bitwuzla are expected on the machine.
`make coverage` runs every test again with coverage counting (outside CI,
because it takes far longer than the other targets), `make model` runs the
rumur models (outside CI) and `make synth` the Yosys and OpenSTA run on ASAP7
(outside CI).

| target | what it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on each shipped build, waivers in `lint/verilator.vlt` |
| `elab` | Yosys `read_slang`, rejects latches, loops, undriven and multiply driven nets |
| `test` | unit testbenches in `dv/unit/` and top-level tests in `dv/top/` |
| `model` | rumur models in `model/` |
| `synth` | synthesis and timing, results in `syn/README.rst` |
| `formal` | SymbiYosys proofs of the common parts, properties in `formal/`, results in `doc/formal.rst` |
| `coverage` | line and branch coverage of every test, summary in `build/coverage/summary.txt` |
| `mutants` | planted faults of `dv/mutants/mutants.rst` for the units in `dv/mutants/enabled.txt`, four at a time, results written into the table |

The 256-connection build used for layout is `syn/isz_transport_c256.sv`,
which sets `CFG` to `isz_pkg::CFG_C256`. Everything else is the same
configuration struct.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| Timer lateness, 8,192 armed, two level-1 slots of 2,816 at 12 per 32 ns slot | 0 to 128 ns | 0 to 79 ns | `make test` (dv/unit/timer_wheel) |
| Rate-update error against the float reference | 1 LSB | 1 LSB | `make test` (dv/unit/rue) |
| Context grant latency, idle: hit, clean miss, dirty miss | | 2, 3, 4 cycles | `make test` (dv/unit/ctx_store) |
| Context store throughput under thrash, per slice | | 0.74 to 0.77 acquires per cycle | `make test` (dv/unit/ctx_store) |
| Packets per cycle each way, 2,048 connections, random traffic, two instances | 0.25 over 200,000 cycles | 0.251 TX and 0.254 RX (0.141 and 0.140 data packets) over the first 10,000 cycles, then an assertion stops the run | `make test` (dv/top/test_targets.py) |
| Departure of paced pushes at 90 Mpps on 2,048 connections, against the interval from the previous departure | 99 % within 64 ns, none early | 73.5 % within 64 ns, p99 1,979 ns late, 1,994 of 5,891 up to 24 ns early | `make test` (dv/top/test_targets.py) |
| Cycles from a data-window ACK on `rx` to the connection's next push on `tx`, all connections busy | 40 | 429 (one sample, then an assertion stops the run) | `make test` (dv/top/test_targets.py) |
| Cycles from a data-window ACK on `rx` to the connection's next push on `tx`, one other connection pair busy | 40 | 35 to 160, median 80 (12 samples) | `make test` (dv/top/test_targets.py) |
| Protocol model, one connection, 3 transactions, windows of 4, 2 faults | no error, no deadlock | 2,533,662 states, 166 s | `make model` |
| Context-store pipeline model, 1 slice, 2 lines, 3 ports | no error, bounded grant | 23,860,188 states, 187 s, every grant within 16 cycles | `make model` |
| Proofs of the common parts at small sizes | every property proved | 10 of 10 proofs, 37 s | `make formal` |
| Mutant rows of common, rue, loss and tx_sched | every row killed or proved equivalent | 10 killed, 1 equivalent, 195 to 219 s with 4 jobs | `make mutants` |
| Line and branch coverage of the RTL | 90 % each | 97.6 % of lines (4,172 of 4,273), 97.4 % of branches (1,471 of 1,510), 39 min with 2 workers | `make coverage` |

What each model leaves out is listed in `doc/models.rst`. The protocol model
has one initiator and one target on one connection, a fault budget of two
losses, duplicates or early timeouts per run, no ERROR state, no full windows
and no teardown. The context-store model has one slice and leaves out reset
and the init sweep.

## Known issues

Each line is a feature not yet built, a failing test or a missed target.

| area | issue |
|---|---|
| ordered delivery | `test_push_pull_ordered` fails: an ordered pull completes with its request length instead of the data length, and refused copies on ordered connections can stall the run. |
| random traffic | `test_random_mixed` fails: lossless random traffic on 96 connections stalls with transactions open, and some transactions complete retry-exhausted although nothing is lost. |
| backpressure | `test_backpressure` stays marked as a known issue. It failed on the ordered-connection faults and passed in the last clean-clone run, but it has passed only once so far. |
| RNR and CIE | `test_answers_rnr_cie` fails: pulls stay open after RNR answers on ordered connections. |
| init and first access | `test_init_and_first_access` passes its init and first-access checks, then fails when its traffic phase stops on the watchdog with one pull open after NACKs and resends. |
| lossy network | `dv/top/test_lossy.py` runs both instances through drops, duplicates, reordering and lost-ACK bursts, and the requirements' corner cases. 10 of its 14 tests pass (random traffic with 3 % loss, ACK echo of a retransmission, losses at the edges of a full data window, teardown in lossy traffic and a new set-up, retransmit limit and reclaim, RNR limit with late NACKs, duplicate RNR NACK, pull flood, receive bursts, ACK base jumps). 4 are marked as known issues, because no NACK query is sent while the peer's acknowledged base trails its received base (lost final ACK, RNR NACK lost twice, slow target ULP, random traffic with 8 % loss). The 3 % run passes on its seed, although the same fault can stop it on another draw. PSN wrap is not tested, because PSNs start at zero and no register moves them. |
| receive bursts | `test_receive_bursts` offers 256 back-to-back headers of each type to one connection, with the ULP taking everything at once. `RX_DROP_NO_SLOT` and `RX_DROP_NO_TTT` stay at zero, because `rx_tready` holds the stream, and one connection takes a header every 8 to 27 cycles (256 pushes in 5,300 cycles, 256 pull data in 2,360). |
| receive throughput | Pool reads in the receive processor issue only into an empty next stage, which removes a combinational loop through the pool arbiter and halves the rate of pull data and NACKs. |
| throughput target | `test_throughput` fails: random traffic on 2,048 connections stops on the `a_acquire_stable` assertion of the context store's receive port after about 15,700 cycles, with 0.251 TX and 0.254 RX packets per cycle over the first 10,000 cycles of the window, of which 0.14 are data packets. The 200,000-cycle figure is not yet measured. |
| pacing target | `test_pacing` fails: at 90 Mpps on 2,048 paced connections 73.5 % of pushes leave within 64 ns of their pacing time (p99 1,979 ns late) and 1,994 of 5,891 leave up to 24 ns early. The run also sees 53 pushes sent again after the peer acknowledged them, and the request port takes 0.200 of the 0.225 requests per cycle offered. |
| ACK-to-decision target | `test_ack_to_decision` fails: its one data-window sample at full load takes 429 cycles port to port, and the `a_acquire_stable` assertion then stops the run after about 14,900 cycles of load. `test_ack_to_decision_quiet`, with one other connection pair busy, fails too: a data-window ACK reaches the next push in 35 to 160 cycles port to port. |
| congestion window | A connection set up with `CMD_CWND` of 4 packets sends 96 pushes with none acknowledged, so the congestion window does not limit new data and the congestion-window case of the ACK-to-decision figure cannot be measured (`test_ack_to_decision_quiet`). `test_setup_window` sees the same with `CMD_CWND` of 2 packets, with 12 pushes sent before the first ACK. |
| context size | The context is 1,843 bits against a budget of about 1,300, so the context SRAM is 3.8 Mbit at 2,048 connections. |
| synthesis | `make synth` has run on both transport builds (1,160,889 cells at 256 connections, 1,308,445 at 2,048) and on the units, at the WC corner before placement. Every failing path goes through an unbuffered high-fanout driver, up to 6,656 macro pins on one RAM write mask, and with those drivers disabled the worst slack is +267.56 ps and +463.54 ps. `isz_ctx_store` is 457,888 cells because its line RAMs under 4,096 bits are built from cells and each port's release buffer uses 41 register-file macros. Before placement the timer wheel (WNS -5,564 ps at 2,048 connections, none failing at 256) and the scheduler (-3,346 ps) fail on unbuffered high-fanout nets (see `syn/README.rst`). At 1.16 million cells, the 256-connection build is far past what a layout here can take. Since then the scheduler, registers, rate port and rate-update engine keep their large arrays in RAM macros and, synthesized on their own at 256 connections, take 50,414, 14,760, 9,588 and 32,086 cells. With them, and the rest as before the split timer wheel, the 256-connection build is 994,585 cells. The full-size build has not been run again. `make pnr` has not run. |
| timer wheel | The wheel sustains 2,816 timers in a level-1 slot and 12 in a 32 ns slot. At 2,944 in a level-1 slot, with re-arms, the cascade falls behind and timers fire late (329 ns when the test stopped on its errors). |
| reset | `test_reset_both_mid_traffic` and `test_reset_peer_mid_traffic` (`dv/top/test_regs_reset.py`) pass from one random start state, Verilator seed 7. From seeds 1 to 6, `test_regs_random_start` stops at time 0 on an assertion of `isz_rst_sync`, `isz_ctx_lru` or `isz_rue_div`, before the reset has acted. `tb_single` stops in the same way from seeds 2 and 3. Without `+verilator+seed` every run starts from the same state, so the other top-level tests see only that one. |
| delivery slots | `test_delivery_slot_drops` fails: 20 pushes for one connection in consecutive cycles with `dlv_ready` low stop on the `a_acquire_stable` assertion of the context store's port about 110 cycles later. The same pushes one at a time pass, with 4 dropped as `RX_DROP_NO_SLOT` (`test_delivery_slot_drops_spaced`). |
| review cases | The second review's cases are built into the RTL (attempt numbers, PSN map, pull credits, retry receipt, order-wait NACK), but only the PSN map has a directed test (`dv/unit/rx_proc`, retry and resync lookup). `test_rnr_retry_limit` (`dv/top/test_reclaim.py`) runs one push to its RNR limit with duplicated and late NACKs. The duplicate-RNR-NACK and pull-flood tests pass, the slow-ULP test is a known issue (see lossy network), and the loss-behind-RNR test is not yet written. |
| formal | `make formal` proves the FIFO, skid buffer, free list and arbiter at small sizes only (10 k-induction proofs, see `doc/formal.rst`). The RAM wrappers, the reset synchronizer and every unit outside `rtl/common` have no proof, so the context store's lock ownership (at most one holder per connection) is not proved. |
| coverage | `make coverage` runs outside CI, because it took 39 minutes with 2 workers. Its line figure counts Verilator's line points, which cover statements in `always` blocks and functions and case items, so continuous assignments are counted only through the ternaries they contain, and toggle and expression coverage are not measured. The generated reciprocal table `isz_rue_recip_rom.sv` is left out of the figures, because each of its 4,098 lines is a table entry (3,566 were read). The common parts reach only 71.7 % of lines, because their constant functions run at elaboration and never in simulation. Every test, the 4 known-issue tests among them, adds to the figures, and the figures of ctx_store, timer_wheel, rx_proc and txn will change with their rewrite (they were measured before the timer wheel was split into four modules). No test plan with cover points is written yet. The RTL has one cover property, in the receive processor, and it is hit. |
| mutants | `make mutants` runs the 11 rows of common, rue, loss and tx_sched: 10 killed and M10 proved equivalent by eqy. The 17 rows of ctx_store, timer_wheel, rx_proc and txn were not run again while that RTL is rewritten and keep their last results, and the 2 register rows (M02, M11) have not run, because the top-level tests they need do not all pass. |
