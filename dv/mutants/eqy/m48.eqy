# kb_supd_results at its own defaults (16 lanes), with the result RAM as a black box that
# both designs share
[gold]
read_verilog -sv -lib -I gold/rtl/include gold/rtl/ram/kb_ram_1r1w.v
read_verilog -sv -I gold/rtl/include gold/rtl/core/kb_supd_results.v
prep -top kb_supd_results
flatten
opt_dff
dffinit -ff $sdff Q SRST_VALUE -ff $sdffe Q SRST_VALUE -ff $sdffce Q SRST_VALUE kb_supd_results

[gate]
read_verilog -sv -lib -I gate/rtl/include gate/rtl/ram/kb_ram_1r1w.v
read_verilog -sv -I gate/rtl/include gate/rtl/core/kb_supd_results.v
prep -top kb_supd_results
flatten
opt_dff
dffinit -ff $sdff Q SRST_VALUE -ff $sdffe Q SRST_VALUE -ff $sdffce Q SRST_VALUE kb_supd_results

# The lane ranks are prefix counts of the same left bits as left_count. In the unchanged
# design Yosys merges the two adder chains, so left_count would start from a rank cut free
# at the partition edge; the ranks are therefore no match point.
[match kb_supd_results]
gold-nomatch rank
gate-nomatch rank

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
