module bk_cache
  import bk_pkg::*;
#(
    parameter logic [BK_AGENT_W-1:0] AGENT_ID = '0,
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT,
    parameter type req_t = bk_eng_req_t,
    parameter type rsp_t = bk_eng_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // engine ports
    input  logic [BK_PORTS-1:0] eng_req_valid,
    input  req_t                eng_req       [BK_PORTS],
    output logic [BK_PORTS-1:0] eng_req_ready,
    output logic [BK_PORTS-1:0] eng_rsp_valid,
    output rsp_t                eng_rsp       [BK_PORTS],
    input  logic [BK_PORTS-1:0] eng_rsp_ready,

    // host port
    output logic          host_req_valid,
    output bk_hreq_flit_t host_req,
    input  logic          host_req_ready,
    input  logic          host_rsp_valid,
    input  bk_hrsp_flit_t host_rsp,
    output logic          host_rsp_ready,
    input  logic          host_snp_valid,
    input  bk_snp_t       host_snp,
    output logic          host_snp_ready,
    output logic          host_srsp_valid,
    output bk_srsp_flit_t host_srsp,
    input  logic          host_srsp_ready,

    // device memory
    output logic       axi_ar_valid,
    output bk_axi_ax_t axi_ar,
    input  logic       axi_ar_ready,
    input  logic       axi_r_valid,
    input  bk_axi_r_t  axi_r,
    output logic       axi_r_ready,
    output logic       axi_aw_valid,
    output bk_axi_ax_t axi_aw,
    input  logic       axi_aw_ready,
    output logic       axi_w_valid,
    output bk_axi_w_t  axi_w,
    input  logic       axi_w_ready,
    input  logic       axi_b_valid,
    input  bk_axi_b_t  axi_b,
    output logic       axi_b_ready,

    // registers
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [11:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [3:0]  apb_pstrb,
    input  logic [2:0]  apb_pprot,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,

    output logic irq
);

  logic rst_sync_n;
  logic init_done;

  // arbitration
  logic        [BK_PIPES-1:0] pick_valid;
  bk_pipe_op_t                pick_op        [BK_PIPES];
  logic        [BK_PIPES-1:0] lookup_enable;
  logic        [BK_TAG_READ_COPIES-1:0][BK_SET_W-1:0] lookup_set[BK_PIPES];
  logic        [BK_PIPES-1:0] snp_cand_valid;
  bk_pipe_op_t                snp_cand       [BK_PIPES];
  logic        [BK_PIPES-1:0] snp_grant;
  logic        [BK_SECTORS-1:0] snp_hold;
  logic        [BK_PIPES-1:0] cap_valid;
  bk_pipe_op_t                cap_op         [BK_PIPES];
  logic        [BK_PIPES-1:0] cap_grant;
  logic        [BK_PORTS-1:0] rep_valid      [BK_PIPES];
  bk_pipe_op_t                rep_op         [BK_PIPES][BK_PORTS];
  logic        [BK_PORTS-1:0] rep_grant      [BK_PIPES];
  logic        [BK_PIPES-1:0] mnt_valid;
  bk_pipe_op_t                mnt_op         [BK_PIPES];
  logic        [BK_PIPES-1:0] mnt_grant;
  logic        [BK_PIPES-1:0] flp_valid;
  bk_pipe_op_t                flp_op         [BK_PIPES];
  logic        [BK_PIPES-1:0] flp_grant;
  logic        [BK_WAIT_W:0]  wait_free      [BK_PIPES][BK_PORTS];

  // tag pipes
  logic             [BK_LINE_W-1:0] bias_line          [BK_PIPES];
  logic             [BK_LINE_W-1:0] bias_t1_line       [BK_PIPES];
  logic             [BK_PIPES-1:0]  bias_device;
  logic             [BK_LINE_W-1:0] vb_look_line       [BK_PIPES];
  logic             [BK_LINE_W-1:0] vb_look_t1_line    [BK_PIPES];
  bk_vb_look_t                      vb_look            [BK_PIPES];
  logic             [BK_PIPES-1:0]  wo_t1_valid;
  bk_pipe_op_t                      wo_t1_op           [BK_PIPES];
  logic             [BK_PIPES-1:0]  wo_look_valid;
  bk_pipe_op_t                      wo_look_op         [BK_PIPES];
  logic             [BK_PIPES-1:0]  wo_conflict;
  logic             [BK_SECTORS-1:0] wo_failed          [BK_PIPES];
  logic             [BK_PIPES-1:0]  wo_ways;
  logic             [BK_PIPES-1:0]  wo_entries;
  logic             [BK_PIPES-1:0]  mshr_avail_new;
  logic             [BK_PIPES-1:0]  mshr_avail_replay;
  logic             [BK_PIPES-1:0]  vb_avail;
  logic                             vb_spare;
  logic             [BK_VICTIM_W-1:0] vb_alloc_idx     [BK_PIPES];
  logic             [BK_PIPES-1:0]  bank_cmd_valid;
  bk_bank_cmd_t                     bank_cmd           [BK_PIPES];
  logic             [BK_PIPES-1:0]  miss_valid;
  bk_miss_t                         miss               [BK_PIPES];
  logic             [BK_PIPES-1:0]  park_valid;
  bk_park_t                         park               [BK_PIPES];
  logic             [BK_PIPES-1:0]  victim_alloc_valid;
  bk_victim_alloc_t                 victim_alloc       [BK_PIPES];
  logic             [BK_PIPES-1:0]  victim_take_valid;
  bk_victim_take_t                  victim_take        [BK_PIPES];
  logic             [BK_PIPES-1:0]  snp_res_valid;
  bk_snp_res_t                      snp_res            [BK_PIPES];
  logic             [BK_PIPES-1:0]  probe_res_valid;
  bk_probe_res_t                    probe_res          [BK_PIPES];
  logic             [BK_PIPES-1:0]  probe_hold;
  logic             [BK_PIPES-1:0]  install_valid;
  bk_install_t                      install            [BK_PIPES];
  logic             [BK_PIPES-1:0]  fix_install_valid;
  bk_install_t                      fix_install        [BK_PIPES];
  logic                             fit_valid          [BK_FILL_FLIGHT];
  logic             [BK_LINE_W-1:0] fit_line           [BK_FILL_FLIGHT];

  // data array
  logic            [BK_SECTORS-1:0] st_valid;
  bk_st_data_t                      st_data        [BK_SECTORS];
  logic                             fill_st_valid;
  bk_st_data_t                      fill_st_data;
  logic            [BK_PORTS-1:0]   ret_valid;
  bk_ret_t                          ret            [BK_PORTS];
  logic            [BK_PORTS-1:0]   sdb_free;
  logic            [BK_SDB_W-1:0]   sdb_free_slot  [BK_PORTS];
  logic            [BK_SECTORS-1:0] snp_data_valid;
  bk_sector_data_t                  snp_data       [BK_SECTORS];
  logic            [BK_SECTORS-1:0] cap_data_valid;
  bk_sector_data_t                  cap_data       [BK_SECTORS];

  // fill path
  logic          fill_book_valid;
  bk_fill_book_t fill_book;
  logic          fill_book_ready;
  logic          fill_ret_ok;
  logic          fill_valid;
  bk_fill_cmd_t  fill_cmd;
  logic          hfill_valid;
  bk_fill_t      hfill;
  logic          hfill_ready;
  logic          mfill_valid;
  bk_fill_t      mfill;
  logic          mfill_ready;

  // requests towards the host and memory
  logic        own_valid;
  bk_own_req_t own;
  logic        own_ready;
  logic        ack_valid;
  bk_ack_t     ack;
  logic        ack_ready;
  logic        mrd_valid;
  bk_mem_rd_t  mrd;
  logic        mrd_ready;
  logic        flp_own_valid;
  bk_own_req_t flp_own;
  logic        flp_own_ready;
  logic        flp_grant_valid;
  bk_ack_t     flp_grant_ack;

  // victim buffer and write-backs
  logic                     cap_done_valid;
  logic [BK_VICTIM_W-1:0]   cap_done_victim;
  logic [BK_PIPES-1:0]      vb_free;
  logic [CFG.victims+CFG.trackers-1:0] evict_entries;
  logic                     wbf_valid;
  bk_hreq_flit_t            wbf;
  logic                     wbf_ready;
  logic                     wback_valid;
  bk_wb_done_t              wback;
  logic                     mwb_valid;
  bk_mem_wb_t               mwb;
  logic                     mwb_ready;
  logic                     mwb_done_valid;
  bk_wb_done_t              mwb_done;
  logic                     vsnp_data_valid;
  bk_sector_data_t          vsnp_data;
  logic                     vsnp_data_ready;

  // bias and maintenance control
  logic [BK_ADDR_W-1:28]     window_base;
  logic                      window_en;
  logic                      flip_cmd_valid;
  logic [BK_PAGE_W-1:0]      flip_cmd_page;
  logic                      flip_cmd_device;
  logic                      flip_busy;
  logic                      flip_done;
  logic                      flip_refused;
  logic                      flip_active;
  logic [BK_PAGE_LINE_W-1:0] flip_page;
  logic                      mshr_page_busy;
  logic                      evict_page_busy;
  logic                      maint_cmd_valid;
  bk_maint_op_e              maint_cmd_op;
  logic [BK_LINE_W-1:0]      maint_lo;
  logic [BK_LINE_W-1:0]      maint_hi;
  logic                      maint_busy;
  logic                      maint_done;
  logic [BK_PIPES-1:0]       maint_hold_valid;
  logic [bk_clog2(CFG.sets)-1:0] maint_hold_set [BK_PIPES];
  logic                      maint_hold_wait;

  // events and errors
  bk_evt_t                      evt          [BK_EVT_SOURCES];
  bk_evt_t                      tag_evt      [BK_PIPES];
  logic    [BK_ERR_SOURCES-1:0] err_valid;
  bk_err_t                      err          [BK_ERR_SOURCES];

  bk_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  bk_port #(
      .CFG  (CFG),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_port (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .enable         (init_done),
      .eng_req_valid  (eng_req_valid),
      .eng_req        (eng_req),
      .eng_req_ready  (eng_req_ready),
      .eng_rsp_valid  (eng_rsp_valid),
      .eng_rsp        (eng_rsp),
      .eng_rsp_ready  (eng_rsp_ready),
      .snp_valid      (snp_cand_valid),
      .snp_op         (snp_cand),
      .snp_grant      (snp_grant),
      .snp_hold       (snp_hold),
      .cap_valid      (cap_valid),
      .cap_op         (cap_op),
      .cap_grant      (cap_grant),
      .rep_valid      (rep_valid),
      .rep_op         (rep_op),
      .rep_grant      (rep_grant),
      .mnt_valid      (mnt_valid),
      .mnt_op         (mnt_op),
      .mnt_grant      (mnt_grant),
      .flp_valid      (flp_valid),
      .flp_op         (flp_op),
      .flp_grant      (flp_grant),
      .wait_free      (wait_free),
      .pick_valid     (pick_valid),
      .pick_op        (pick_op),
      .lookup_enable  (lookup_enable),
      .lookup_set     (lookup_set),
      .bias_line      (bias_line),
      .fill_book_valid(fill_book_valid),
      .fill_book      (fill_book),
      .fill_book_ready(fill_book_ready),
      .fill_ret_ok    (fill_ret_ok),
      .st_valid       (st_valid),
      .st_data        (st_data),
      .fill_st_valid  (fill_st_valid),
      .fill_st_data   (fill_st_data),
      .sdb_free       (sdb_free),
      .sdb_free_slot  (sdb_free_slot),
      .ret_valid      (ret_valid),
      .ret            (ret),
      .evt            (evt[0])
  );

  for (genvar pipe = 0; pipe < BK_PIPES; pipe++) begin : g_pipe
    bk_tag_pipe #(
        .CFG (CFG),
        .PIPE(pipe)
    ) u_tag_pipe (
        .clk               (clk),
        .rst_n             (rst_sync_n),
        .pick_valid        (pick_valid[pipe]),
        .pick_op           (pick_op[pipe]),
        .lookup_enable     (lookup_enable[pipe]),
        .lookup_set        (lookup_set[pipe]),
        .bias_t1_line      (bias_t1_line[pipe]),
        .bias_device       (bias_device[pipe]),
        .flip_active       (flip_active),
        .flip_page         (flip_page),
        .maint_lo          (maint_lo),
        .maint_hi          (maint_hi),
        .hold_valid        (maint_hold_valid[pipe]),
        .hold_set          (maint_hold_set[pipe]),
        .vb_look_line      (vb_look_line[pipe]),
        .vb_look_t1_line   (vb_look_t1_line[pipe]),
        .vb_look           (vb_look[pipe]),
        .wo_t1_valid       (wo_t1_valid[pipe]),
        .wo_t1_op          (wo_t1_op[pipe]),
        .wo_look_valid     (wo_look_valid[pipe]),
        .wo_look_op        (wo_look_op[pipe]),
        .wo_conflict       (wo_conflict[pipe]),
        .wo_failed         (wo_failed[pipe]),
        .wo_ways           (wo_ways[pipe]),
        .wo_entries        (wo_entries[pipe]),
        .mshr_avail_new    (mshr_avail_new[pipe]),
        .mshr_avail_replay (mshr_avail_replay[pipe]),
        .vb_avail          (vb_avail[pipe]),
        .vb_spare          (vb_spare),
        .vb_alloc_idx      (vb_alloc_idx[pipe]),
        .bank_cmd_valid    (bank_cmd_valid[pipe]),
        .bank_cmd          (bank_cmd[pipe]),
        .miss_valid        (miss_valid[pipe]),
        .miss              (miss[pipe]),
        .park_valid        (park_valid[pipe]),
        .park              (park[pipe]),
        .victim_alloc_valid(victim_alloc_valid[pipe]),
        .victim_alloc      (victim_alloc[pipe]),
        .victim_take_valid (victim_take_valid[pipe]),
        .victim_take       (victim_take[pipe]),
        .snp_res_valid     (snp_res_valid[pipe]),
        .snp_res           (snp_res[pipe]),
        .probe_res_valid   (probe_res_valid[pipe]),
        .probe_res         (probe_res[pipe]),
        .probe_hold        (probe_hold[pipe]),
        .install_valid     (install_valid[pipe]),
        .install           (install[pipe]),
        .fix_install_valid (fix_install_valid[pipe]),
        .fix_install       (fix_install[pipe]),
        .fit_valid         (fit_valid),
        .fit_line          (fit_line),
        .evt               (tag_evt[pipe])
    );
  end

  assign evt[1] = tag_evt[0];
  assign evt[2] = tag_evt[1];

  bk_data #(
      .CFG(CFG)
  ) u_data (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .bank_cmd_valid(bank_cmd_valid),
      .bank_cmd      (bank_cmd),
      .st_valid      (st_valid),
      .st_data       (st_data),
      .fill_valid    (fill_valid),
      .fill_cmd      (fill_cmd),
      .fill_st_valid (fill_st_valid),
      .fill_st_data  (fill_st_data),
      .ret_valid     (ret_valid),
      .ret           (ret),
      .sdb_free      (sdb_free),
      .sdb_free_slot (sdb_free_slot),
      .snp_data_valid(snp_data_valid),
      .snp_data      (snp_data),
      .cap_data_valid(cap_data_valid),
      .cap_data      (cap_data)
  );

  bk_mshr #(
      .CFG(CFG)
  ) u_mshr (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .miss_valid       (miss_valid),
      .miss             (miss),
      .park_valid       (park_valid),
      .park             (park),
      .mshr_avail_new   (mshr_avail_new),
      .mshr_avail_replay(mshr_avail_replay),
      .wo_t1_valid      (wo_t1_valid),
      .wo_t1_op         (wo_t1_op),
      .wo_look_valid    (wo_look_valid),
      .wo_look_op       (wo_look_op),
      .wo_conflict      (wo_conflict),
      .wo_failed        (wo_failed),
      .wo_ways          (wo_ways),
      .wo_entries       (wo_entries),
      .wait_free        (wait_free),
      .rep_valid        (rep_valid),
      .rep_op           (rep_op),
      .rep_grant        (rep_grant),
      .own_valid        (own_valid),
      .own              (own),
      .own_ready        (own_ready),
      .ack_valid        (ack_valid),
      .ack              (ack),
      .ack_ready        (ack_ready),
      .mrd_valid        (mrd_valid),
      .mrd              (mrd),
      .mrd_ready        (mrd_ready),
      .hfill_valid      (hfill_valid),
      .hfill            (hfill),
      .hfill_ready      (hfill_ready),
      .mfill_valid      (mfill_valid),
      .mfill            (mfill),
      .mfill_ready      (mfill_ready),
      .fill_book_valid  (fill_book_valid),
      .fill_book        (fill_book),
      .fill_book_ready  (fill_book_ready),
      .fill_ret_ok      (fill_ret_ok),
      .fill_valid       (fill_valid),
      .fill_cmd         (fill_cmd),
      .install_valid    (install_valid),
      .install          (install),
      .fix_install_valid(fix_install_valid),
      .fix_install      (fix_install),
      .fit_valid        (fit_valid),
      .fit_line         (fit_line),
      .cap_done_valid   (cap_done_valid),
      .cap_done_victim  (cap_done_victim),
      .vb_free          (vb_free),
      .flip_active      (flip_active),
      .hold_wait        (maint_hold_wait),
      .flip_page        (flip_page),
      .flip_page_busy   (mshr_page_busy),
      .evt              (evt[3]),
      .err_valid        (err_valid[0]),
      .err              (err[0])
  );

  bk_host #(
      .CFG     (CFG),
      .AGENT_ID(AGENT_ID)
  ) u_host (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .enable         (init_done),
      .hreq_valid     (host_req_valid),
      .hreq           (host_req),
      .hreq_ready     (host_req_ready),
      .hrsp_valid     (host_rsp_valid),
      .hrsp           (host_rsp),
      .hrsp_ready     (host_rsp_ready),
      .snp_valid      (host_snp_valid),
      .snp            (host_snp),
      .snp_ready      (host_snp_ready),
      .srsp_valid     (host_srsp_valid),
      .srsp           (host_srsp),
      .srsp_ready     (host_srsp_ready),
      .own_valid      (own_valid),
      .own            (own),
      .own_ready      (own_ready),
      .ack_valid      (ack_valid),
      .ack            (ack),
      .ack_ready      (ack_ready),
      .flp_own_valid  (flp_own_valid),
      .flp_own        (flp_own),
      .flp_own_ready  (flp_own_ready),
      .flp_grant_valid(flp_grant_valid),
      .flp_grant      (flp_grant_ack),
      .wbf_valid      (wbf_valid),
      .wbf            (wbf),
      .wbf_ready      (wbf_ready),
      .wback_valid    (wback_valid),
      .wback          (wback),
      .hfill_valid    (hfill_valid),
      .hfill          (hfill),
      .hfill_ready    (hfill_ready),
      .snp_cand_valid (snp_cand_valid),
      .snp_cand       (snp_cand),
      .snp_grant      (snp_grant),
      .snp_hold       (snp_hold),
      .snp_res_valid  (snp_res_valid),
      .snp_res        (snp_res),
      .snp_data_valid (snp_data_valid),
      .snp_data       (snp_data),
      .vsnp_data_valid(vsnp_data_valid),
      .vsnp_data      (vsnp_data),
      .vsnp_data_ready(vsnp_data_ready),
      .evt            (evt[4]),
      .err_valid      (err_valid[1]),
      .err            (err[1])
  );

  bk_evict #(
      .CFG(CFG)
  ) u_evict (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .victim_alloc_valid(victim_alloc_valid),
      .victim_alloc      (victim_alloc),
      .vb_avail          (vb_avail),
      .vb_spare          (vb_spare),
      .vb_alloc_idx      (vb_alloc_idx),
      .vb_look_t1_line   (vb_look_t1_line),
      .vb_look_line      (vb_look_line),
      .vb_look           (vb_look),
      .victim_take_valid (victim_take_valid),
      .victim_take       (victim_take),
      .cap_valid         (cap_valid),
      .cap_op            (cap_op),
      .cap_grant         (cap_grant),
      .cap_data_valid    (cap_data_valid),
      .cap_data          (cap_data),
      .cap_done_valid    (cap_done_valid),
      .cap_done_victim   (cap_done_victim),
      .wbf_valid         (wbf_valid),
      .wbf               (wbf),
      .wbf_ready         (wbf_ready),
      .mwb_valid         (mwb_valid),
      .mwb               (mwb),
      .mwb_ready         (mwb_ready),
      .wback_valid       (wback_valid),
      .wback             (wback),
      .mwb_done_valid    (mwb_done_valid),
      .mwb_done          (mwb_done),
      .vsnp_data_valid   (vsnp_data_valid),
      .vsnp_data         (vsnp_data),
      .vsnp_data_ready   (vsnp_data_ready),
      .flip_active       (flip_active),
      .flip_page         (flip_page),
      .flip_page_busy    (evict_page_busy),
      .vb_free           (vb_free),
      .busy_entries      (evict_entries),
      .evt               (evt[5]),
      .err_valid         (err_valid[2]),
      .err               (err[2])
  );

  bk_mem #(
      .CFG(CFG)
  ) u_mem (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .axi_ar_valid   (axi_ar_valid),
      .axi_ar         (axi_ar),
      .axi_ar_ready   (axi_ar_ready),
      .axi_r_valid    (axi_r_valid),
      .axi_r          (axi_r),
      .axi_r_ready    (axi_r_ready),
      .axi_aw_valid   (axi_aw_valid),
      .axi_aw         (axi_aw),
      .axi_aw_ready   (axi_aw_ready),
      .axi_w_valid    (axi_w_valid),
      .axi_w          (axi_w),
      .axi_w_ready    (axi_w_ready),
      .axi_b_valid    (axi_b_valid),
      .axi_b          (axi_b),
      .axi_b_ready    (axi_b_ready),
      .mrd_valid      (mrd_valid),
      .mrd            (mrd),
      .mrd_ready      (mrd_ready),
      .mfill_valid    (mfill_valid),
      .mfill          (mfill),
      .mfill_ready    (mfill_ready),
      .mwb_valid      (mwb_valid),
      .mwb            (mwb),
      .mwb_ready      (mwb_ready),
      .mwb_done_valid (mwb_done_valid),
      .mwb_done       (mwb_done),
      .bias_line      (bias_line),
      .bias_t1_line   (bias_t1_line),
      .bias_device    (bias_device),
      .window_base    (window_base),
      .window_en      (window_en),
      .init_done      (init_done),
      .flip_cmd_valid (flip_cmd_valid),
      .flip_cmd_page  (flip_cmd_page),
      .flip_cmd_device(flip_cmd_device),
      .flip_busy      (flip_busy),
      .flip_done      (flip_done),
      .flip_refused   (flip_refused),
      .flip_active    (flip_active),
      .flip_page      (flip_page),
      .mshr_page_busy (mshr_page_busy),
      .evict_page_busy(evict_page_busy),
      .flp_valid      (flp_valid),
      .flp_op         (flp_op),
      .flp_grant      (flp_grant),
      .probe_res_valid(probe_res_valid),
      .probe_res      (probe_res),
      .flp_own_valid  (flp_own_valid),
      .flp_own        (flp_own),
      .flp_own_ready  (flp_own_ready),
      .flp_grant_valid(flp_grant_valid),
      .flp_grant_ack  (flp_grant_ack),
      .evt            (evt[6]),
      .err_valid      (err_valid[3]),
      .err            (err[3])
  );

  bk_regs #(
      .CFG     (CFG),
      .AGENT_ID(AGENT_ID)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .psel           (apb_psel),
      .penable        (apb_penable),
      .pwrite         (apb_pwrite),
      .paddr          (apb_paddr),
      .pwdata         (apb_pwdata),
      .pstrb          (apb_pstrb),
      .pprot          (apb_pprot),
      .prdata         (apb_prdata),
      .pready         (apb_pready),
      .pslverr        (apb_pslverr),
      .init_done      (init_done),
      .evt            (evt),
      .err_valid      (err_valid),
      .err            (err),
      .window_base    (window_base),
      .window_en      (window_en),
      .maint_cmd_valid(maint_cmd_valid),
      .maint_cmd_op   (maint_cmd_op),
      .maint_lo       (maint_lo),
      .maint_hi       (maint_hi),
      .maint_busy     (maint_busy),
      .maint_done     (maint_done),
      .flip_cmd_valid (flip_cmd_valid),
      .flip_cmd_page  (flip_cmd_page),
      .flip_cmd_device(flip_cmd_device),
      .flip_busy      (flip_busy),
      .flip_done      (flip_done),
      .flip_refused   (flip_refused),
      .irq            (irq)
  );

  bk_maint #(
      .CFG(CFG)
  ) u_maint (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .cmd_valid      (maint_cmd_valid),
      .cmd_op         (maint_cmd_op),
      .busy           (maint_busy),
      .done           (maint_done),
      .mnt_valid      (mnt_valid),
      .mnt_op         (mnt_op),
      .mnt_grant      (mnt_grant),
      .probe_res_valid(probe_res_valid),
      .probe_res      (probe_res),
      .probe_hold     (probe_hold),
      .hold_valid     (maint_hold_valid),
      .hold_set       (maint_hold_set),
      .hold_wait      (maint_hold_wait),
      .evict_entries  (evict_entries)
  );

`ifndef SYNTHESIS
  closed_before_init :
  assert property (@(posedge clk) !init_done |-> eng_req_ready == '0 && !host_rsp_ready && !host_snp_ready);
  status_only_before_init :
  assert property (@(posedge clk) !init_done && apb_pready |-> !apb_pwrite && apb_paddr[11:2] == 10'h002);

  // a request parks on a hold one cycle after its match, so its set is still held or the wait level is
  // in its low cycle after the release, and the request cannot miss its wake
  for (genvar pipe = 0; pipe < BK_PIPES; pipe++) begin : g_hold_checks
    hold_park_woken :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
        park_valid[pipe] && park[pipe].park && park[pipe].reason == BK_WAIT_HOLD |->
        (maint_hold_valid[pipe] && maint_hold_set[pipe] == park[pipe].op.line[bk_clog2(CFG.sets)-1:0])
        || !maint_hold_wait);
  end

  // the memory unit answers for the line of the last pick, which the tag pipe holds in T1
  for (genvar pipe = 0; pipe < BK_PIPES; pipe++) begin : g_bias_checks
    logic picked;
    logic [BK_LINE_W-1:0] picked_line;

    always_ff @(posedge clk or negedge rst_sync_n) begin
      if (!rst_sync_n) begin
        picked <= 1'b0;
      end else begin
        picked <= pick_valid[pipe];
      end
    end

    always_ff @(posedge clk) begin
      picked_line <= bias_line[pipe];
    end

    bias_line_follows :
    assert property (@(posedge clk) disable iff (!rst_sync_n) picked |-> bias_t1_line[pipe] == picked_line);
  end
`endif

endmodule
