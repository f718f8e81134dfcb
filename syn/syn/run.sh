#!/bin/sh
# synthesis and timing of kb_syn at full size, at the ASAP7 slow corner, from the repository root
# usage: syn/syn/run.sh [output folder]
set -e
out=${1:-build/syn/syn}
lib=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$out"

for name in INVBUF_RVT_SS_nldm_220122 SIMPLE_RVT_SS_nldm_211120 AO_RVT_SS_nldm_211120 OA_RVT_SS_nldm_211120; do
  zcat "$lib/asap7sc7p5t_$name.lib.gz" >"$out/$name.lib"
done
cp "$lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$out/SEQ_RVT_SS_nldm_220123.lib"
libs=""
for file in "$out"/*.lib; do
  libs="$libs -liberty $file"
done

yosys -q -l "$out/yosys.log" -p "
  read_slang -I rtl/include rtl/tables/kb_rom_h.v rtl/core/kb_syn.v --top kb_syn
  synth -flatten -top kb_syn
  dfflibmap -liberty $out/SEQ_RVT_SS_nldm_220123.lib
  abc -D 2500 $libs
  opt_clean
  tee -o $out/stat.txt stat $libs
  write_verilog -noattr $out/kb_syn.v
"

# buffer the high-fanout nets before timing, because abc leaves them unbuffered;
# the clock is given in ps, the unit of the ASAP7 libraries
platform=$FLOW_HOME/platforms/asap7
cat >"$out/sta.tcl" <<STA
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach file [glob $out/*.lib] { read_liberty \$file }
read_verilog $out/kb_syn.v
link_design kb_syn
create_clock -name clk -period 2500 [get_ports clk]
set_input_delay 0 -clock clk [delete_from_list [all_inputs] [get_ports clk]]
set_output_delay 0 -clock clk [all_outputs]
set_max_fanout 16 [current_design]
repair_design
report_checks -path_delay max -group_path_count 1 -digits 1
report_wns
report_design_area
exit
STA
openroad -no_splash -exit "$out/sta.tcl" | tee "$out/sta.txt"
