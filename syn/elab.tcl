set top $::env(CLN_TOP)
set filelist $::env(CLN_FILELIST)

yosys read_slang --top $top -f $filelist
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys check -assert

# no latches
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$sr} {t:$dlatchsr}
