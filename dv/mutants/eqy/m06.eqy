# kb_supd_arb at its defaults (as kb_supd passes them) and with two carriers
[script]
read_verilog -sv <<EOT
module kb_supd_arb_pair (
input wire clk,
input wire rst_n,
input wire [5:0] flush,
input wire [11:0] want,
input wire [11:0] applied,
input wire [23:0] applied_count,
output wire [11:0] alloc,
output wire [23:0] held_late,
output wire [15:0] load_valid,
output wire [23:0] load_carrier,
output wire [15:0] load_index
);
kb_supd_arb u_four (
.clk(clk),
.rst_n(rst_n),
.flush(flush[3:0]),
.want(want[7:0]),
.applied(applied[7:0]),
.applied_count(applied_count[15:0]),
.alloc(alloc[7:0]),
.held_late(held_late[15:0]),
.load_valid(load_valid[7:0]),
.load_carrier(load_carrier[15:0]),
.load_index(load_index[7:0])
);
kb_supd_arb #(
.CARRIERS(2)
) u_two (
.clk(clk),
.rst_n(rst_n),
.flush(flush[5:4]),
.want(want[11:8]),
.applied(applied[11:8]),
.applied_count(applied_count[23:16]),
.alloc(alloc[11:8]),
.held_late(held_late[23:16]),
.load_valid(load_valid[15:8]),
.load_carrier(load_carrier[23:16]),
.load_index(load_index[15:8])
);
endmodule
EOT

[gold]
read_verilog -sv -I gold/rtl/include gold/rtl/core/kb_supd_arb.v
prep -top kb_supd_arb_pair

[gate]
read_verilog -sv -I gate/rtl/include gate/rtl/core/kb_supd_arb.v
prep -top kb_supd_arb_pair

[strategy sat]
use sat
depth 5
