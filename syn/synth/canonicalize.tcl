# one module per distinct engine, unit and array cell
set merge_in $::env(OBJECTS_DIR)/1_1_instances.rtlil
set merge_out $::env(OBJECTS_DIR)/1_1_merged.rtlil
write_rtlil $merge_in
puts [exec -- $::env(PYTHON_EXE) [file join [file dirname [info script]] merge_modules.py] $merge_in $merge_out]
design -reset
read_rtlil $merge_out
hierarchy -check -top $::env(DESIGN_NAME)
