# parameters:

# The free slot is compared only in cycles of the free pulse, because the flatten
# unit reads it only then. Its register therefore goes unmatched, and the pulse
# logic is added to every partition that reads the pulse.
[gold]
read_slang --empty-blackboxes --top fsh_ow_free_view rtl/fsh_pkg.sv dv/mutants/equiv/fsh_fifo_box.sv rtl/fsh_ow_grad.sv rtl/fsh_ow.sv dv/mutants/equiv/fsh_ow_free_view.sv
prep -top fsh_ow_free_view
memory_map
opt_clean

[gate]
read_slang --empty-blackboxes --top fsh_ow_free_view rtl/fsh_pkg.sv dv/mutants/equiv/fsh_fifo_box.sv rtl/fsh_ow_grad.sv @GATE@/rtl/fsh_ow.sv dv/mutants/equiv/fsh_ow_free_view.sv
prep -top fsh_ow_free_view
memory_map
opt_clean

[match fsh_ow_free_view]
gold-nomatch u_ow.free_slot_q
gate-nomatch u_ow.free_slot_q
gold-nomatch u_ow.ow_flat_free_slot
gate-nomatch u_ow.ow_flat_free_slot
gold-nomatch free_slot
gate-nomatch free_slot

# Prove each data bus in one partition instead of one per bit
[collect fsh_ow_free_view]
group *wdata*
group *rd_data*
group *ow_cmd_end*
group *cmd_ow_job*
group *wstrb*
group *cmd_ow_cycle*
group *awaddr*
group *flat_ow_sample*
group *aw_push*
group *sample_stat*
group *info_push*
group *grad_ow_beat*
group *grad_ow_end*

[partition fsh_ow_free_view]
amend *free_valid*

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
