// Tag store checks in simulation

// A write-update rewrites the beats of its own valid entry, which fsh_hot_chk
// checks, so only the fill engine's writes are held to the frozen beats.

bind fsh_hot fml_hot_chk #(
    .HOT_SETS (HOT_SETS),
    .HOT_WAYS (HOT_WAYS),
    .HOT_BEATS(HOT_BEATS)
) u_fml_hot_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .hot_issue_row_valid(hot_issue_row_valid),
    .hot_issue_row      (hot_issue_row),
    .tag_wr_en          (u_tags.tag_wr_en),
    .tag_wr_set         (u_tags.tag_wr_set),
    .tag_wr_way         (u_tags.tag_wr_way),
    .tag_wr_tag         (u_tags.tag_wr_tag),
    .alloc_en           (u_tags.alloc_en),
    .alloc_set          (u_tags.alloc_set),
    .alloc_way          (u_tags.alloc_way),
    .done_en            (u_tags.done_en),
    .done_ok            (u_tags.done_ok),
    .done_set           (u_tags.done_set),
    .done_way           (u_tags.done_way),
    .unpin_en           (u_tags.unpin_en),
    .unpin_set          (u_tags.unpin_set),
    .unpin_ways         (u_tags.unpin_ways),
    .clear_all          (u_tags.clear_all),
    .inject_arm         (u_tags.inject_arm),
    .inject             (u_tags.inject),
    .tags_valid         (u_tags.valid_q),
    .tags_busy          (u_tags.busy_q),
    .data_wr_en         (u_data.wr_en && !u_upd.data_wr_en),
    .data_wr_beat       (u_data.wr_beat)
);
