# the column table is the stub of the kb_supd proof, which passes the position through
[gold]
read_verilog -sv -I gold/rtl/include formal/supd/kb_rom_h_stub.v gold/rtl/core/kb_supd_apply.v kb_supd_apply_seen.v
prep -top kb_supd_apply_seen
flatten
opt_dff
dffinit -ff $sdff Q SRST_VALUE -ff $sdffe Q SRST_VALUE -ff $sdffce Q SRST_VALUE kb_supd_apply_seen

[gate]
read_verilog -sv -I gate/rtl/include formal/supd/kb_rom_h_stub.v gate/rtl/core/kb_supd_apply.v kb_supd_apply_seen.v
prep -top kb_supd_apply_seen
flatten
opt_dff
dffinit -ff $sdff Q SRST_VALUE -ff $sdffe Q SRST_VALUE -ff $sdffce Q SRST_VALUE kb_supd_apply_seen

# the toggle column of an unfilled lane and the data it reaches stay inside one sequential partition
[match kb_supd_apply_seen]
gold-nomatch u_apply.lane_valid
gold-nomatch u_apply.lane_col
gold-nomatch u_apply.flip_col_reg
gold-nomatch ft_data
gold-nomatch u_apply.ft_src_data

[collect kb_supd_apply_seen]
group ft_src_data,ft_src_valid,u_apply.ft_src_valid,u_apply.ft_src_held,u_apply.flip_valid_reg

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
