`verilator_config

// The three key layouts declare one package name, cla_layout_pkg, so that the
// units import it unchanged and the file list alone picks the layout.
lint_off -rule DECLFILENAME -file "rtl/pkg/cla_layout_*.sv" -match "*cla_layout_pkg*"

// The packages hold the widths and sizes of the whole block, and not every
// build uses each of them. An unused package constant carries no logic.
lint_off -rule UNUSEDPARAM -file "rtl/pkg/*.sv"

// The overflow entry has no reset, so its copy check waits for the first
// edge through a simulation-only flag that starts at zero.
lint_off -rule PROCASSINIT -file "rtl/cla_ovf_entry.sv" -match "*copy_loaded*"
