# Flat gate-level netlist of pl_demo_logic in kyupy's primitive cells
# usage: yosys -c dv/demo/demo_netlist.tcl -- <output folder>
yosys -import

if {$argc != 1} {
  error "usage: yosys -c demo_netlist.tcl -- <output folder>"
}
set out_dir [lindex $argv 0]
set src_dir [file dirname [file normalize [info script]]]
file mkdir $out_dir

read_slang --top pl_demo_logic \
  $src_dir/pl_demo_pkg.sv \
  $src_dir/pl_demo_bank_group.sv \
  $src_dir/pl_demo_sched.sv \
  $src_dir/pl_demo_front.sv \
  $src_dir/pl_demo_logic.sv

hierarchy -check -top pl_demo_logic
synth -flatten -top pl_demo_logic -noabc
abc -g AND,NAND,OR,NOR,XOR,XNOR,MUX
opt_clean -purge

# The logic must stay purely combinational, every state bit is a scan cell outside it
select -assert-none t:*DFF* t:*DLATCH* t:*SR* t:\$mem*
check -assert

techmap -map $src_dir/demo_kyupy_cells.v
opt_clean -purge
select -assert-none t:\$*
stat
write_verilog -noattr -noexpr -nohex -nodec $out_dir/pl_demo_logic_netlist.v
