set engines $::env(CLN_ENGINES)
set cells $::env(CLN_CELLS)
set filelist $::env(CLN_FILELIST)
set seq_lib $::env(CLN_SEQ_LIB)
set libs $::env(CLN_LIBS)
set netlist $::env(CLN_NETLIST)

yosys read_slang --keep-hierarchy --top cln_top -f $filelist -G NUM_ENGINES=$engines -G NUM_CELLS=$cells
yosys hierarchy -check -top cln_top

# cell ports for the checks after mapping
foreach lib [concat $seq_lib $libs] {
  yosys read_liberty -lib $lib
}

# the arrays of the ram wrappers stay behavioural, as the macros would, and everything else goes to cells
yosys synth -top cln_top -noabc -run :fine
yosys opt -fast -full
yosys memory_map {cln_ram_1*} %n
yosys opt -full
yosys techmap
yosys opt -fast

# flops first, so abc sees the inverters that the QN outputs need
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}
yosys dfflibmap -liberty $seq_lib {*}$dont_use_args

# abc crashes on liberty mapping without a delay target
set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}
yosys abc -D 2080 {*}$lib_args {*}$dont_use_args

yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys opt_clean -purge
yosys check -assert
yosys select -assert-none {t:$*} {t:$mem_v2} %d
yosys tee -q -o [file dirname $netlist]/synth.stat stat -liberty $seq_lib {*}$lib_args
yosys write_verilog -noattr $netlist
