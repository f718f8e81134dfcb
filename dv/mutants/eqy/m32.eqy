[gold]
read_verilog -sv -I gold/rtl/include gold/rtl/common/kb_fifo.v gold/rtl/rx/kb_rxsync_search.v gold/rtl/rx/kb_rxsync_gear.v gold/rtl/rx/kb_rxsync.v
chparam -set ROWS 510 kb_rxsync
prep -top kb_rxsync
dffinit -ff $sdff Q SRST_VALUE -ff $sdffe Q SRST_VALUE -ff $sdffce Q SRST_VALUE kb_rxsync

[gate]
read_verilog -sv -I gate/rtl/include gate/rtl/common/kb_fifo.v gate/rtl/rx/kb_rxsync_search.v gate/rtl/rx/kb_rxsync_gear.v gate/rtl/rx/kb_rxsync.v
chparam -set ROWS 510 kb_rxsync
prep -top kb_rxsync
dffinit -ff $sdff Q SRST_VALUE -ff $sdffe Q SRST_VALUE -ff $sdffce Q SRST_VALUE kb_rxsync

# the receive state and the good count stay inside one sequential partition
[match kb_rxsync]
gold-nomatch good_reg
gold-nomatch good_next
gold-nomatch state_reg
gold-nomatch state_next
gold-nomatch lock_candidate

[collect kb_rxsync]
group rx_state,speculating_reg,gear_start_reg,leave,lock_now,mark_count_reg,mark_now,bad_next,abort

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
