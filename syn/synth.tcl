yosys -import

set top [lindex $argv 0]
set build [lindex $argv 1]
set period [lindex $argv 2]
set sources [lrange $argv 3 end]
set libs [lsort [glob $build/lib/*.lib]]
set seq_lib [lsearch -inline $libs *SEQ*]
set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}
set ram_max_bits 4096

# The timing of the platform's fakeram7 macros stands in for every ram macro until each gets its own.
set ram_input {
    @KIND@ (@NAME@) {
      @TYPE@
      direction : input;
      capacitance : 5;
      timing () {
        related_pin : clk;
        timing_type : setup_rising;
        rise_constraint (scalar) { values ("50"); }
        fall_constraint (scalar) { values ("50"); }
      }
      timing () {
        related_pin : clk;
        timing_type : hold_rising;
        rise_constraint (scalar) { values ("50"); }
        fall_constraint (scalar) { values ("50"); }
      }
    }
}
set ram_cell {
  cell (@MACRO@) {
    interface_timing : true;
    pin (clk) {
      direction : input;
      clock : true;
      capacitance : 25;
    }
@INPUTS@
    bus (ram_rdata) {
      bus_type : bits@WIDTH@;
      direction : output;
      timing () {
        related_pin : clk;
        timing_type : rising_edge;
        cell_rise (scalar) { values ("218"); }
        cell_fall (scalar) { values ("218"); }
        rise_transition (scalar) { values ("20"); }
        fall_transition (scalar) { values ("20"); }
      }
    }
  }
}
set bus_type {
  type (bits@WIDTH@) {
    base_type : array;
    data_type : bit;
    bit_width : @WIDTH@;
    bit_from : @MSB@;
    bit_to : 0;
    downto : true;
  }
}

proc clog2 {value} {
  set bits 1
  while {(1 << $bits) < $value} {
    incr bits
  }
  return $bits
}

proc ram_liberty {macro base size width} {
  set addr_width [clog2 $size]
  if {$base eq "pnf_ram_1p"} {
    set ports [list ram_en 1 ram_we 1 ram_addr $addr_width ram_wdata $width]
  } else {
    set ports [list ram_we 1 ram_waddr $addr_width ram_wdata $width ram_re 1 ram_raddr $addr_width]
  }
  set inputs ""
  foreach {name bits} $ports {
    if {$bits == 1} {
      append inputs [string map [list @KIND@ pin @NAME@ $name @TYPE@ ""] $::ram_input]
    } else {
      append inputs [string map [list @KIND@ bus @NAME@ $name @TYPE@ "bus_type : bits$bits;"] $::ram_input]
    }
  }
  return [string map [list @MACRO@ $macro @INPUTS@ $inputs @WIDTH@ $width] $::ram_cell]
}

foreach lib $libs {
  read_liberty -lib $lib
}
read_slang {*}$sources --top $top --keep-hierarchy
hierarchy -check -top $top
yosys proc
memory_collect

# large rams become macros
set report [open $build/blackboxes.txt w]
set macros {}
set cells ""
set bus_widths {}
set memories [tee -q -s result.string select -list t:\$mem_v2]
foreach path [split [string trim $memories] "\n"] {
  if {$path eq ""} {
    continue
  }
  set module [string range $path 0 [expr {[string first "/" $path] - 1}]]
  set instance [string range $path [expr {[string first "/" $path] + 1}] end]
  set width [rtlil::get_param -uint $module $instance WIDTH]
  set size [rtlil::get_param -uint $module $instance SIZE]
  set base [lindex [split $module "\$"] 0]
  if {$width * $size <= $ram_max_bits || ![string match pnf_ram_* $base]} {
    continue
  }
  set macro ${base}_${size}x${width}
  puts $report "$macro $module"
  if {[lsearch -exact $macros $macro] < 0} {
    lappend macros $macro
    append cells [ram_liberty $macro $base $size $width]
    lappend bus_widths [clog2 $size] $width
    yosys rename $module $macro
    blackbox $macro
  }
  chtype -map $module $macro
}
close $report

if {[llength $macros] > 0} {
  set lib [open $build/lib/rams.lib w]
  puts $lib "library (pnf_rams) \{"
  puts $lib {
  delay_model : table_lookup;
  time_unit : "1ps";
  voltage_unit : "1V";
  current_unit : "1mA";
  capacitive_load_unit (1, ff);
  nom_process : 1;
  nom_voltage : 0.63;
  nom_temperature : 100;}
  foreach bits [lsort -integer -unique $bus_widths] {
    puts -nonewline $lib [string map [list @WIDTH@ $bits @MSB@ [expr {$bits - 1}]] $bus_type]
  }
  puts $lib "$cells\}"
  close $lib
}

# generic synthesis, then cells
synth -top $top -flatten -noabc -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
opt -purge

# flip-flops named after their registers
yosys rename -wire
dfflibmap -liberty $seq_lib {*}$dont_use
opt
setundef -zero
set abc_args {}
if {[info exists ::env(SYN_ABC_FAST)] && $::env(SYN_ABC_FAST) eq "1"} {
  lappend abc_args -fast
}
abc -D $period -constr $build/abc.constr {*}$abc_args {*}$lib_args {*}$dont_use
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
tee -o $build/check.txt check -mapped
tee -o $build/stat.txt stat {*}$lib_args
write_verilog -noattr $build/$top.v

# OpenSTA reads no parameters, so they are dropped from black-box instances
set netlist [open $build/$top.v]
set text [read $netlist]
close $netlist
regsub -all -line {^(\s*\S+) #\((\n\s+\.[^\n]*)+\n\s*\)} $text {\1} text
set netlist [open $build/$top.v w]
puts -nonewline $netlist $text
close $netlist
