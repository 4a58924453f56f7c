`verilator_config
// Lint waivers, each with its reason

// The lint judges the two-bit register of the reset synchronizer as one
// signal. Its first stage feeds the second on the clock, and the second stage
// is the asynchronous reset of every flop of Akebia-RC.
lint_off -rule SYNCASYNCNET -file "*rtl/prim/akb_rst_sync.sv" -match "*'akb_rc.u_rst_sync.sync_q'*"

// The tuser flag keeps the name the interface specification gives it
// (abort). Verilator renames C++ words in the model it writes, so the clash
// it warns of cannot occur.
lint_off -rule SYMRSVDWORD -file "*rtl/akb_pkg.sv" -match "*'abort'*"

// pready_o is the synchronized reset itself, which is also every flop's
// asynchronous reset, so that the APB port reads ready exactly when the
// logic behind it is out of reset.
lint_off -rule SYNCASYNCNET -file "*rtl/akb_ec.sv" -match "*'pready_o'*"
