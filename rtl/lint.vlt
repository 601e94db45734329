`verilator_config

// the package holds constants of both builds and of the register header, so each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/common/ptd_pkg.sv"

// the rx entry field abort is a plain struct member, the clash with a C++ name is harmless
lint_off -rule SYMRSVDWORD -file "*rtl/common/ptd_pkg.sv"

// a reset synchronizer is asynchronously cleared and synchronously released by design
lint_off -rule SYNCASYNCNET -file "*rtl/common/ptd_reset_sync.sv"

// the stream-only build has no user of the link-up state
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ptd_top_s4.sv" -match "*fsm_link_up*"

// every unit takes all four reset nets and uses those that its registers need
lint_off -rule UNUSEDSIGNAL -file "*rtl/*" -match "*'rst_n'*"
