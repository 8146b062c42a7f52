`verilator_config
// The package holds constants for every unit, and no single module uses all of them
lint_off -rule UNUSEDPARAM -file "*/fsh_pkg.sv"

// The hidden bit of a rounded significand is implied by the exponent field
lint_off -rule UNUSEDSIGNAL -file "*/fsh_fp32_add.sv" -match "*'mantissa'*"

// The exponent differences keep their borrow bit, but the swap decision uses a compare
lint_off -rule UNUSEDSIGNAL -file "*/fsh_fp32_add.sv" -match "*'a_minus_b'*"
lint_off -rule UNUSEDSIGNAL -file "*/fsh_fp32_add.sv" -match "*'b_minus_a'*"

// Index fetch queues are paced by credits and slot counts, so their ready and level outputs stay open
lint_off -rule PINCONNECTEMPTY -file "*/fsh_idx*.sv"

// Each index fetch stage reads only its own fields of the job, table and stage structs
lint_off -rule UNUSEDSIGNAL -file "*/fsh_idx*.sv" -match "*'cmd_idx_job'*"
lint_off -rule UNUSEDSIGNAL -file "*/fsh_idx*.sv" -match "*'start_info'*"
lint_off -rule UNUSEDSIGNAL -file "*/fsh_idx*.sv" -match "*'walk_info'*"
lint_off -rule UNUSEDSIGNAL -file "*/fsh_idx*.sv" -match "*'info_q2'*"
lint_off -rule UNUSEDSIGNAL -file "*/fsh_idx*.sv" -match "*'info'*"
lint_off -rule UNUSEDSIGNAL -file "*/fsh_idx*.sv" -match "*'cur_rec_q'*"
lint_off -rule UNUSEDSIGNAL -file "*/fsh_idx*.sv" -match "*'off_creq_push_ready'*"

// The flop arrays of the RAM wrappers hold no control state, so only the macro mapping uses the reset
lint_off -rule UNUSEDSIGNAL -file "*/fsh_ram_*.sv" -match "*'rst_n'*"

// Each gradient stage reads only its own fields of the job, bag, head and row structs
lint_off -rule UNUSEDSIGNAL -file "*/fsh_grad_*.sv" -match "*'job_q'*"
lint_off -rule UNUSEDSIGNAL -file "*/fsh_grad_bag.sv" -match "*'bag_in'*"
lint_off -rule UNUSEDSIGNAL -file "*/fsh_grad_lookup.sv" -match "*'head'*"
lint_off -rule UNUSEDSIGNAL -file "*/fsh_grad_lookup.sv" -match "*'row_in'*"

// Entry and word indexes have the width of the largest build, and smaller builds use their low bits
lint_off -rule UNUSEDSIGNAL -file "*/fsh_grad_*.sv" -match "*'list_rd_index'*"
lint_off -rule UNUSEDSIGNAL -file "*/fsh_grad_acc.sv" -match "*'acc_rd_word'*"
