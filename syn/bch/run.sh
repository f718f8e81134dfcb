#!/bin/sh
# one full-size kb_bch against the ASAP7 slow corner; run from the repository root
# usage: syn/bch/run.sh [output folder]
set -e
out=${1:-build/syn/bch}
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

rtl=""
for file in core/kb_gf_mul core/kb_bch_frobenius core/kb_bch_locator core/kb_bch_roots core/kb_bch \
  tables/kb_rom_inv tables/kb_rom_log tables/kb_rom_cubic_pair tables/kb_rom_cube_root; do
  rtl="$rtl rtl/$file.v"
done

# Map the tables to logic before synth (memory -nordff), because memory_dff would merge
# the register beside each table into it and move the table into the previous stage.
yosys -q -l "$out/yosys.log" -p "
  read_slang -I rtl/include $rtl --top kb_bch
  memory -nordff
  synth -flatten -top kb_bch
  dfflibmap -liberty $out/SEQ_RVT_SS_nldm_220123.lib
  abc -D 2500 $libs
  opt_clean -purge
  tee -o $out/stat.txt stat $libs
  write_verilog -noattr $out/kb_bch.v
"

# abc leaves high-fanout nets unbuffered, so repair them before timing; the ASAP7
# libraries count time in ps
platform=$FLOW_HOME/platforms/asap7
cat >"$out/sta.tcl" <<STA
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach file [glob $out/*.lib] { read_liberty \$file }
read_verilog $out/kb_bch.v
link_design kb_bch
create_clock -name clk -period 2500 [get_ports clk]
set_input_delay 0 -clock clk [delete_from_list [all_inputs] [get_ports clk]]
set_output_delay 0 -clock clk [all_outputs]
set_max_fanout 16 [current_design]
repair_design
report_checks -path_delay max -group_path_count 1 -digits 1
report_checks -path_delay max -group_path_count 40 -endpoint_path_count 1 -unique_paths_to_endpoint -format end -digits 1
report_wns
report_design_area
exit
STA
openroad -no_splash -exit "$out/sta.tcl" | tee "$out/sta.txt"
