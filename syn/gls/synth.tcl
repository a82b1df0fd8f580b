set engines $::env(CLN_ENGINES)
set cells $::env(CLN_CELLS)
set seq_lib $::env(CLN_SEQ_LIB)
set libs $::env(CLN_LIBS)
set netlist $::env(CLN_NETLIST)
set filelist $::env(CLN_FILELIST)

yosys read_slang --keep-hierarchy --top cln_top -f $filelist -G NUM_ENGINES=$engines -G NUM_CELLS=$cells
yosys hierarchy -check -top cln_top

# cell ports for the checks after mapping
foreach lib [concat $seq_lib $libs] {
  yosys read_liberty -lib $lib
}

yosys synth -top cln_top -noabc

# flops first, so abc sees the inverters that the QN outputs need
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}
yosys dfflibmap -liberty $seq_lib {*}$dont_use_args
set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}
yosys abc -D 2080 {*}$lib_args {*}$dont_use_args
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys opt_clean -purge
yosys check -assert
yosys select -assert-none {t:$*}
yosys tee -q -o [file dirname $netlist]/synth.stat stat -liberty $seq_lib {*}$lib_args
yosys write_verilog -noattr -noexpr -nohex -nodec $netlist
