# Gate-level checks

`make gl` synthesizes the whole design (`wz_elab_top`, both engines) with
Yosys into a flat ASAP7 netlist at `GL_LANES` lanes, 32 by default. The RAM
wrappers take the macro mapping, so the netlist holds the macros as black
boxes and every run adds the simulation models from `dv/macros`. The netlist
is rebuilt only when the RTL or the synthesis script is newer.

| Check | Simulator | Cell models | Passes when |
|---|---|---|---|
| Cell models | Icarus | PDK models and the Liberty models side by side | every cell matches the PDK's model on random stimulus |
| Ports | Python, slang | none | the reset bench and the stand-in connect every port of the top by name |
| Reset release from X | Icarus | PDK models | every control output is known after reset |
| Top-level tests (`GL_TESTS`, default `small_zc dl_zc2 uci_n32`, seed `SEED`) | Verilator | Liberty models, written out per cell | the testbench reports `PASS` against the model's vectors |

## Reset check

The reset bench holds `rst_n` low for 8 cycles with every input idle and
known, while every flop and macro word starts at X, and then checks these 14
outputs in each of the 64 cycles after release:

| Port | Checked bits |
|---|---|
| `s_llr_rsp_o` | `tready` |
| `m_llr_req_o` | `tvalid` |
| `m_axi_sys_req_o`, `m_axi_harq_req_o` | `aw_valid`, `w_valid`, `b_ready`, `ar_valid`, `r_ready` |
| `s_apb_rsp_o` | `pready` |
| `irq_o` | the whole port |

Icarus leaves an input that an instance does not connect floating without a
warning, so `ports.py` compares the ports of the top with the named
connections of the reset bench and of the stand-in `wz_top.sv`, and fails on
a port missing on either side, on `.*` and on connections by position. It
reads the ports of the RTL top from slang's AST dump before synthesis and
those of the netlist module after it, and the reset check runs only when the
netlist's ports match. Icarus cannot read the RTL, so the bench is also compiled against
an empty module with the RTL top's ports and the widths of
`wz_gl_ports.sv`, and a port width warning fails that build.
`dv/gl/run.sh --ports` runs only these steps, in a few seconds and without
synthesis.

## Cell models

Verilator does not run the UDP tables of the PDK's models, so `cells.py`
writes a model of every cell from the `function`, `ff` and `latch` groups of
the Liberty files used by synthesis. Flops keep their asynchronous clear and
preset, including the case of both asserted. Cells with a statetable (the
clock gates, which synthesis does not use) are left out, so a netlist that
contained one would fail to elaborate. The first check compares each model
with the PDK's own model in Icarus and fails on any difference.

Verilator took over 20 minutes at 3.8 GB without finishing when the netlist
instantiated these models as 416,000 modules, because inlining that many
instances grows faster than linearly. `expand.py` therefore writes each cell
instance out as its model's body, with the pins replaced by the nets they
connect. Nets, assignments and the macro instances are copied unchanged, and
pins tied by a TIEHI or TIELO cell become constants. Verilator and the C++
compiler then build the testbench in under ten minutes. The C++ is compiled
without optimization, because the short test does not need the speed.

## Limits

- The test runs at 32 lanes, the smallest configuration the top accepts, so
  only tests whose lifting sizes are at most 32 apply. `small_zc` (uplink) and
  `dl_zc2` (downlink, Zc 2) are two. The UCI path does not depend on the
  lane count, and `uci_n32` decodes its smallest codes (N = 32). One testbench build serves every test.
  `smoke` (Zc 384) is rejected by a 32-lane design and is not run.
- `engine_balance` reads engine nets that synthesis does not keep, and
  `run.sh` refuses it.
- The models carry no timing. Timing is covered by synthesis and layout.
