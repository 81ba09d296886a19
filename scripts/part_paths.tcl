# word-level netlist of the engine, every instance kept, for scripts/part_paths.py
set defines {-D SYNTHESIS}
if {$::env(WFEC_PATHS_KMAX) ne ""} {
  lappend defines -D WFEC_KMAX=$::env(WFEC_PATHS_KMAX)
}
yosys read_slang {*}$defines --ignore-assertions --keep-hierarchy \
  -f $::env(WFEC_PATHS_FILELIST) --top $::env(WFEC_PATHS_TOP)
yosys hierarchy -check -top $::env(WFEC_PATHS_TOP)
yosys proc

# constants folded inside each module, as synthesis of a part would
yosys opt_expr
yosys opt_clean
yosys write_json $::env(WFEC_PATHS_JSON)
