yosys -import

set out_dir $::env(KHB_SYN_OUT)
set top khb_top
if {[info exists ::env(KHB_SYN_TOP)]} {
  set top $::env(KHB_SYN_TOP)
}
set file_list rtl/khb.f
if {[info exists ::env(KHB_SYN_LIST)]} {
  set file_list $::env(KHB_SYN_LIST)
}
set parameters $::env(KHB_SYN_PARAMS)
set cell_libs $::env(KHB_CELL_LIBS)
set macro_libs $::env(KHB_MACRO_LIBS)
set dff_lib $::env(KHB_DFF_LIB)
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set period_ps 3125

foreach lib [concat $cell_libs $macro_libs] {
  if {![file readable $lib]} {
    error "liberty file not found: $lib"
  }
}
file mkdir $out_dir

# cells and macros as black boxes
foreach lib [concat $cell_libs $macro_libs] {
  read_liberty -lib -setattr liberty_cell $lib
}

read_slang -D KHB_FAKERAM --ignore-assertions --keep-hierarchy --top $top {*}$parameters \
  -f $file_list
hierarchy -check -top $top

# triplicated registers as elaborated
select khb_tmr_reg*
write_json -selected $out_dir/tmr_modules.json
select -clear

# one netlist module per unit below the top
set units {}
foreach path [split [string trim [tee -q -s result.string select -list $top/c:*]] "\n"] {
  set instance [lindex [split $path /] 1]
  if {[string index $instance 0] eq "\$"} {
    continue
  }
  lappend units $instance
}
set modules [split [string trim [tee -q -s result.string select -list-mod *]] "\n"]
set unit_modules {}
set unit_mark "\$$top."
foreach module $modules {
  set split_at [string first $unit_mark $module]
  if {$split_at < 0} {
    continue
  }
  set unit [string range $module [expr {$split_at + [string length $unit_mark]}] end]
  if {[lsearch -exact $units $unit] >= 0} {
    rtlil::set_attr -mod -uint $module keep_hierarchy 1
    lappend unit_modules $module
  }
}
if {[llength $unit_modules] != [llength $units]} {
  error "found [llength $unit_modules] unit modules for [llength $units] unit instances"
}

# generic synthesis
synth -top $top -flatten -noabc -run :fine
synth -top $top -flatten -noabc -run fine:
chformal -remove
delete t:\$print
opt -purge

# cell mapping
set lib_args {}
foreach lib [concat $cell_libs $macro_libs] {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach pattern $dont_use {
  lappend dont_use_args -dont_use $pattern
}
dfflibmap -liberty $dff_lib {*}$dont_use_args
opt

# flip-flops named after their registers for the timing reports
yosys rename -wire -suffix _reg t:DFF*

setundef -zero

# abc driver and load as the platform sets them
set constraints [open $out_dir/abc.constr w]
puts $constraints "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constraints "set_load 3.898"
close $constraints
abc -D $period_ps -constr $out_dir/abc.constr {*}$lib_args {*}$dont_use_args
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# reports and netlist
tee -o $out_dir/check.txt check -assert -mapped
tee -o $out_dir/stat.txt stat -top $top {*}$lib_args
tee -q -o $out_dir/stat.json stat -json -top $top
write_verilog -noattr -noexpr -nohex -nodec $out_dir/$top.v
