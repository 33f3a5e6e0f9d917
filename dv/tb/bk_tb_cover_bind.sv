// probes on the port lists of three units, for what the ports of bk_cache cannot show
bind bk_tag_decide bk_tb_cover_decide #(
    .CFG(CFG)
) u_cov_decide (
    .clk              (clk),
    .rst_n            (rst_n),
    .op_valid         (op_valid),
    .op               (op),
    .way_tag_equal    (way_tag_equal),
    .way_state        (way_state),
    .way_pending      (way_pending),
    .way_active       (way_active),
    .way_device       (way_device),
    .bias_device      (bias_device),
    .held             (held),
    .captured         (captured),
    .tracked          (tracked),
    .victim_take_valid(victim_take_valid),
    .victim_take      (victim_take)
);

bind bk_tag_pipe bk_tb_cover_access u_cov_access (
    .clk           (clk),
    .rst_n         (rst_n),
    .bank_cmd_valid(bank_cmd_valid),
    .bank_cmd      (bank_cmd),
    .miss_valid    (miss_valid),
    .miss          (miss)
);

bind bk_mshr bk_tb_cover_mshr #(
    .CFG(CFG)
) u_cov_mshr (
    .clk           (clk),
    .rst_n         (rst_n),
    .mshr_avail_new(mshr_avail_new),
    .rep_valid     (rep_valid)
);
