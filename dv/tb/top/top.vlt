`verilator_config
// testbench view of kb_wmem, read through VPI by tb_top.cpp

// data plane, flip plane and both syndrome store copies, as flops or macro models
public_flat_rd -module "kb_ram_1p" -var "mem"
public_flat_rd -module "kb_ram_1r1w" -var "mem"
public_flat_rd -module "kb_macro_1p_model" -var "mem"
public_flat_rd -module "kb_macro_1r1w_model" -var "mem"

// window state and the arrival position
public_flat_rd -module "kb_wmem_ctrl" -var "epoch_reg"
public_flat_rd -module "kb_wmem_ctrl" -var "gen_reg"
public_flat_rd -module "kb_wmem_ctrl" -var "active_reg"
public_flat_rd -module "kb_wmem_ctrl" -var "forming_reg"
public_flat_rd -module "kb_wmem_ctrl" -var "clearing_reg"
public_flat_rd -module "kb_wmem_ctrl" -var "blocks_reg"
public_flat_rd -module "kb_wmem_ctrl" -var "arrive_slot_reg"
public_flat_rd -module "kb_wmem_ctrl" -var "clear_row_*_reg"
public_flat_rd -module "kb_wmem" -var "win_leave"

// retirement reads, request and returned rows
public_flat_rd -module "kb_wmem" -var "ret_valid"
public_flat_rd -module "kb_wmem" -var "ret_slot"
public_flat_rd -module "kb_wmem" -var "ret_row"
public_flat_rd -module "kb_wmem" -var "ret_data"
public_flat_rd -module "kb_wmem" -var "ret_flip"

// deltas and toggles accepted but not yet in a RAM
public_flat_rd -module "kb_credit_queue" -var "valid_reg"
public_flat_rd -module "kb_credit_queue" -var "live_reg"
public_flat_rd -module "kb_credit_queue" -var "data_reg"
public_flat_rd -module "kb_wmem_synbank" -var "modify_*_reg"
public_flat_rd -module "kb_wmem_flipbank" -var "modify_*_reg"
public_flat_rd -module "kb_wmem_flipbank" -var "zero_valid_reg"

// kb_supd writes on their way in
public_flat_rd -module "kb_wmem" -var "sd_*"
public_flat_rd -module "kb_wmem" -var "ft_*"

// writes of validated results still in kb_supd
public_flat_rd -module "kb_supd_apply" -var "own_*_reg"
public_flat_rd -module "kb_supd_apply" -var "flip_*_reg"
public_flat_rd -module "kb_supd_wqueue" -var "entry_*_reg"

// syndrome write reports to the dirty bitmaps of kb_sched
public_flat_rd -module "kb_wmem" -var "wr_*"

// slot accounting of kb_sched, as kb_stat receives it
public_flat_rd -module "kb_sched" -var "slots_used"
public_flat_rd -module "kb_sched" -var "interval_*"

// inputs of kb_sched, for the cycle-level model of the sharing cases
public_flat_rd -module "kb_sched" -var "flush"
public_flat_rd -module "kb_sched" -var "rx_*"
public_flat_rd -module "kb_sched" -var "skip_off"
public_flat_rd -module "kb_sched" -var "weight"
public_flat_rd -module "kb_sched" -var "credit_ok"
public_flat_rd -module "kb_sched" -var "win_*"
public_flat_rd -module "kb_sched" -var "wr_*"
public_flat_rd -module "kb_sched" -var "rel_*"
public_flat_rd -module "kb_sched" -var "judged_rel_*"
public_flat_rd -module "kb_sched" -var "syn_*"
public_flat_rd -module "kb_sched" -var "result_backlog"

// ranking and deficits of kb_sched, read by the sharing cases
public_flat_rd -module "kb_sched_arb" -var "deficit_reg"
public_flat_rd -module "kb_sched_arb" -var "ranked"
public_flat_rd -module "kb_sched_arb" -var "head_ok"
public_flat_rd -module "kb_sched_arb" -var "grant"
public_flat_rd -module "kb_sched_arb" -var "floor_lane"
public_flat_rd -module "kb_sched_arb" -var "deficit_lane"

// engine results, issue, releases and result credit at kb_supd
public_flat_rd -module "kb_supd" -var "res_*"
public_flat_rd -module "kb_supd" -var "iss_*"
public_flat_rd -module "kb_supd" -var "rel_*"
public_flat_rd -module "kb_supd" -var "judged_rel_*"
public_flat_rd -module "kb_supd" -var "credit_ok"
public_flat_rd -module "kb_supd" -var "rejected"

// engine results and judging of each carrier, read only by the result trace
public_flat_rd -module "kb_supd" -var "res_*"
public_flat_rd -module "kb_supd_carrier" -var "cand_*"
public_flat_rd -module "kb_supd_carrier" -var "judged"
public_flat_rd -module "kb_supd_carrier" -var "applied"
public_flat_rd -module "kb_supd_carrier" -var "in_window"
public_flat_rd -module "kb_supd_carrier" -var "change_reg"
public_flat_rd -module "kb_wmem" -var "win_*"

// units instantiated per carrier, lane or engine stay one class each; inlining them
// repeats their code for every instance and the model takes several times as long to compile
no_inline -module "kb_txfrm"
no_inline -module "kb_enc"
no_inline -module "kb_rxsync"
no_inline -module "kb_syn"
no_inline -module "kb_wmem"
no_inline -module "kb_out"
no_inline -module "kb_bch"
no_inline -module "kb_sched_lane"
no_inline -module "kb_supd_carrier"
