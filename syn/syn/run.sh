#!/bin/sh
# synthesis and timing of kb_syn at full size, at the ASAP7 slow corner, from the repository root
# usage: syn/syn/run.sh [output folder]
set -e
out=${1:-build/syn/syn}
platform=$FLOW_HOME/platforms/asap7
lib=$platform/lib/NLDM
mkdir -p "$out"

for name in INVBUF_RVT_SS_nldm_220122 SIMPLE_RVT_SS_nldm_211120 AO_RVT_SS_nldm_211120 OA_RVT_SS_nldm_211120; do
  zcat "$lib/asap7sc7p5t_$name.lib.gz" >"$out/$name.lib"
done
cp "$lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$out/SEQ_RVT_SS_nldm_220123.lib"
libs=""
for file in "$out"/*.lib; do
  libs="$libs -liberty $file"
done

# abc buffers and sizes after mapping, and -p also buffers the flop outputs
# because they drive the column accumulators
cat >"$out/abc.constr" <<CONSTR
set_driving_cell BUFx2_ASAP7_75t_R
set_load 3.898
CONSTR
cat >"$out/abc.script" <<SCRIPT
strash
&get -n
&fraig -x
&put
scorr
dc2
strash
&get -n
&dch -f
&nf -D 2500
&put
buffer -p -N 16
upsize -D 2500
dnsize -D 2500
stime -p
SCRIPT

yosys -q -l "$out/yosys.log" -p "
  read_slang -I rtl/include rtl/tables/kb_rom_h.v rtl/core/kb_syn.v --top kb_syn
  synth -flatten -top kb_syn
  dfflibmap -liberty $out/SEQ_RVT_SS_nldm_220123.lib
  abc -D 2500 -script $out/abc.script -constr $out/abc.constr -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* $libs
  opt_clean
  tee -o $out/stat.txt stat $libs
  write_verilog -noattr $out/kb_syn.v
"

# buffer again against the wires of a global placement, then time it
# the clock is given in ps, the unit of the ASAP7 libraries
cat >"$out/place.tcl" <<PLACE
set_thread_count [exec nproc]
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach file [glob $out/*.lib] { read_liberty \$file }
read_verilog $out/kb_syn.v
link_design kb_syn
create_clock -name clk -period 2500 [get_ports clk]
set_input_delay 0 -clock clk [delete_from_list [all_inputs] [get_ports clk]]
set_output_delay 0 -clock clk [all_outputs]

initialize_floorplan -utilization 50 -aspect_ratio 1 -core_space 2 -site asap7sc7p5t
source $platform/openRoad/make_tracks.tcl
place_pins -hor_layers M4 -ver_layers M5
global_placement -density 0.6
source $platform/setRC.tcl
estimate_parasitics -placement
repair_design
estimate_parasitics -placement

report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] -group_path_count 1 -digits 1 -fields {fanout cap slew net}
report_wns
report_check_types -max_slew -max_capacitance -violators
report_design_area
exit
PLACE
openroad -no_splash -exit "$out/place.tcl" >"$out/place.log"
sed -n '/^Startpoint/,$p' "$out/place.log" | tee "$out/timing.txt"
