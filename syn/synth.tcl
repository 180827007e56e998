yosys -import

set unit $::env(WZ_UNIT)
set out $::env(WZ_OUT)
set platform $::env(FLOW_HOME)/platforms/asap7
set std_libs [glob $::env(WZ_LIB_DIR)/*.lib]
set dff_lib $::env(WZ_DFF_LIB)
set clock_period 2604

set dont_use_args {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use_args -dont_use $pattern
}
set lib_args {}
foreach lib $std_libs {
  lappend lib_args -liberty $lib
}

# A boxed instance keeps every parameter of its module, local ones included,
# and its stub has none, so all of them are dropped.
proc drop_box_parameters {selection} {
  set text [tee -q -s result.string dump {*}$selection]
  set names {}
  foreach {line name} [regexp -all -inline -line {^\s*parameter \\(\S+)} $text] {
    lappend names $name
  }
  set unset_args {}
  foreach name [lsort -unique $names] {
    lappend unset_args -unset $name
  }
  if {[llength $unset_args] > 0} {
    setparam {*}$unset_args {*}$selection
  }
}

# READ
read_liberty -overwrite -setattr liberty_cell -lib {*}$std_libs
# The engines are boxed at the top because each one is synthesized and
# timed on its own. Every RAM wrapper is boxed everywhere.
set boxes {wz_ram_1r1w wz_ram_1rw}
if {$unit eq "wz_top"} {
  lappend boxes wz_engine
}
set box_args {}
foreach box $boxes {
  lappend box_args --blackboxed-module $box
}
# Shapes are named before any hierarchy pass, because one would resize every
# boxed instance to the ports of the first.
set list_args {}
foreach list $::env(WZ_FILE_LISTS) {
  lappend list_args -f $list
}
read_slang -D SYNTHESIS --ignore-assertions {*}$list_args --top $unit {*}$box_args

# RAM SHAPES
set shapes {}
foreach kind {1r1w 1rw} {
  set listing [tee -q -s result.string select -list t:wz_ram_$kind]
  foreach path [split [string trim $listing] "\n"] {
    if {$path eq ""} {
      continue
    }
    set split [string first "/" $path]
    set module [string range $path 0 [expr {$split - 1}]]
    set cell [string range $path [expr {$split + 1}] end]
    set width [rtlil::get_param -uint $module $cell WIDTH]
    set depth [rtlil::get_param -uint $module $cell DEPTH]
    set name wz_ram_${kind}_w${width}_d${depth}
    if {[lsearch -exact $shapes "$kind $width $depth"] < 0} {
      lappend shapes "$kind $width $depth"
    }
    chtype -set $name t:wz_ram_$kind r:WIDTH=$width %i r:DEPTH=$depth %i
  }
}
drop_box_parameters {t:wz_ram_1r1w_* t:wz_ram_1rw_*}
set shape_file [open $out/ram_shapes.txt w]
puts $shape_file [join $shapes "\n"]
close $shape_file
exec python3 syn/ram_model.py $out/ram_shapes.txt --lib-dir $platform/lib/NLDM \
  --liberty $out/ram_models.lib --verilog $out/ram_models.v --table $out/ram_macros.txt
read_verilog -lib $out/ram_models.v
if {$unit eq "wz_top"} {
  drop_box_parameters t:wz_engine
  read_verilog -lib $out/engine_box.v
}
hierarchy -check -top $unit

# GENERIC SYNTHESIS
synth -top $unit -flatten -noabc -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
opt -purge
yosys rename -wire

# TECHNOLOGY MAPPING
techmap -map $platform/yoSys/cells_latch_R.v
dfflibmap -liberty $dff_lib {*}$dont_use_args
opt
setundef -zero
set constraint_file [open $out/abc.constr w]
puts $constraint_file "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constraint_file "set_load 3.898"
close $constraint_file
# The engine goes through ABC's default delay script, because the flow's
# speed script, with its five mapping rounds, did not finish the 384-lane
# engine in 13 minutes.
if {$unit eq "wz_engine"} {
  set abc_script {}
} else {
  set abc_script [list -script $::env(FLOW_HOME)/scripts/abc_speed.script]
}
abc {*}$abc_script {*}$lib_args {*}$dont_use_args -constr $out/abc.constr -D $clock_period
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y

# REPORTS AND NETLIST
tee -o $out/check.txt check -mapped
tee -o $out/stat.txt stat {*}$lib_args
select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr} t:DHLx* t:DLLx*
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
