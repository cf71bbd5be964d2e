# Ardabil-SPC

Ardabil-SPC is a stateful packet classifier for a pair of 100GbE
directions. It is designed to classify every packet against 4,096
prioritized five-tuple rules for IPv4 and IPv6 and a 256-rule overlay,
to track up to 32K connections, and to forward or drop each packet after
one constant latency. It is written in Verilog-2005 with bound
SystemVerilog checkers for one 450 MHz clock (`aclk`) with a synchronous
active-low reset (`aresetn`). The units are still being written, and
`doc/known_issues.rst` lists what is not built yet.

## Block diagram

```
                              +--> ard_label --> ard_rfc --+
 s_axis0 --> ard_parse --+    |                            |
                         +--> ard_slot --> ard_ovl --------+--> ard_ftab --> ard_verdict --> m_axis0
 s_axis1 --> ard_parse --+    |                            |    ard_state         |     \--> m_axis1
                              +--> ard_hash ---------------+    ard_age           |
                                                                                  +------> m_axis_log
 s_axis0, s_axis1 beats --------------------------------------> delay lines in ard_verdict

 s_axil  --> ard_ctl (registers, table windows, commands) --> irq
```

Each port's beats enter a delay line in `ard_verdict` while `ard_parse`
builds the packet's key. `ard_slot` gives each port one slot in three
and keeps the third for maintenance. The key then goes through the
address labels (`ard_label`), Recursive Flow Classification (`ard_rfc`)
and the overlay (`ard_ovl`), and in parallel through `ard_hash` to the
flow table (`ard_ftab`), where `ard_state` updates the connection and
`ard_age` expires idle entries. `ard_verdict` forwards or drops the
packet as it leaves its delay line. `ard_ctl` serves the AXI4-Lite
control port.

## Build and test

You need Verilator 5.052, slang, Verible, GNU make and Python 3 with
scapy, and the synthesis and simulation tools listed in
[tools/README.rst](tools/README.rst).
Run the checks of every landing with:

```
make lint elab test
```

`make lint` lints every shipped build, `make elab` reads it as synthesis
does and refuses latches, combinational loops and undriven or multiply
driven nets, and `make test` runs every self-checking test and prints a
summary. `make help` lists the other targets. Outputs go to `build/`,
and `SEED=N` selects the random seed of the tests (1 by default).

`.ci/run` installs what the checks need and runs the same command.

To add a build or a test, edit the Makefile:

| Variable or macro | Use |
|---|---|
| `LINT_TOPS` | `top:file-list` pairs that `make lint` checks |
| `ELAB_TOPS` | `top:file-list` pairs that `make elab` checks |
| `verilator_test` | `$(eval $(call verilator_test,NAME,TOP,FILE_LIST,C_SOURCES,EXTRA_FLAGS,PLUSARGS))` defines `test-NAME` |
| `python_test` | `$(eval $(call python_test,NAME,SCRIPT,ARGS))` defines `test-NAME` |
| `TESTS` | names of the tests that `make test` runs |
| `KNOWN_FAIL` | tests whose failure is reported but does not fail `make test`, each with an entry in `doc/known_issues.rst` |

File lists give paths from the top of the repository. Lint waivers go in
`rtl/lint_waivers.vlt` (Verilator) and `rtl/lint_waivers_slang.f`
(slang), each with its reason.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, registers and behaviour seen from outside |
| `doc/architecture.rst` | Units, pipeline and budgets |
| `doc/design_review.rst` | Review findings and the tests that cover them |
| `doc/ram_mapping.rst` | RAM wrappers, FIFO and macro mapping |
| `doc/known_issues.rst` | Known failures and missing features |

## Tools

[tools/README.rst](tools/README.rst) lists the tool versions and which
tool runs each step.
