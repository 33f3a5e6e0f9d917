module bk_home_mem
  import bk_home_pkg::*;
#(
    parameter bk_home_cfg_t CFG = BKH_CFG_DEFAULT,
    parameter type axi_ax_t = bk_home_axi_ax_t,
    parameter type axi_w_t = bk_home_axi_w_t,
    parameter type axi_r_t = bk_home_axi_r_t,
    parameter type axi_b_t = bk_home_axi_b_t
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // tables
    input  logic           rd_valid,
    input  bkh_mem_rd_t    rd,
    output logic           rd_ready,
    output logic           rdata_valid,
    output bkh_mem_rdata_t rdata,
    input  logic           wr_valid,
    input  bkh_mem_wr_t    wr,
    output logic           wr_ready,
    output logic           wdone_valid,
    output bkh_mem_wdone_t wdone,

    // data buffer
    output logic                                       alloc_valid,
    output logic [    BKH_SECTORS-1:0]                 alloc_mask,
    input  logic                                       alloc_ready,
    input  logic [    BKH_SECTORS-1:0][BKH_SLOT_W-1:0] alloc_slot,
    output logic                                       db_claim,
    output logic                                       db_write,
    output logic [     BKH_SLOT_W-1:0]                 db_write_slot,
    output logic [BKH_SECTOR_BITS-1:0]                 db_write_data,
    output logic                                       db_read_valid,
    input  logic                                       db_read_ready,
    output logic [     BKH_SLOT_W-1:0]                 db_read_slot,
    input  logic [BKH_SECTOR_BITS-1:0]                 db_read_data,

    // axi4 manager
    output logic    axi_ar_valid,
    output axi_ax_t axi_ar,
    input  logic    axi_ar_ready,
    input  logic    axi_r_valid,
    input  axi_r_t  axi_r,
    output logic    axi_r_ready,
    output logic    axi_aw_valid,
    output axi_ax_t axi_aw,
    input  logic    axi_aw_ready,
    output logic    axi_w_valid,
    output axi_w_t  axi_w,
    input  logic    axi_w_ready,
    input  logic    axi_b_valid,
    input  axi_b_t  axi_b,
    output logic    axi_b_ready,

    // read errors first, then write errors
    output logic     [1:0] err_valid,
    output bkh_err_t       err      [2],
    output bkh_evt_t       evt
);

  logic ar_sent;
  logic aw_sent;

  bk_home_mem_rd #(
      .CFG     (CFG),
      .axi_ax_t(axi_ax_t),
      .axi_r_t (axi_r_t)
  ) u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (enable),
      .rd_valid     (rd_valid),
      .rd           (rd),
      .rd_ready     (rd_ready),
      .alloc_valid  (alloc_valid),
      .alloc_mask   (alloc_mask),
      .alloc_ready  (alloc_ready),
      .alloc_slot   (alloc_slot),
      .axi_ar_valid (axi_ar_valid),
      .axi_ar       (axi_ar),
      .axi_ar_ready (axi_ar_ready),
      .axi_r_valid  (axi_r_valid),
      .axi_r        (axi_r),
      .axi_r_ready  (axi_r_ready),
      .db_claim     (db_claim),
      .db_write     (db_write),
      .db_write_slot(db_write_slot),
      .db_write_data(db_write_data),
      .rdata_valid  (rdata_valid),
      .rdata        (rdata),
      .err_valid    (err_valid[0]),
      .err          (err[0]),
      .ar_sent      (ar_sent)
  );

  bk_home_mem_wr #(
      .CFG     (CFG),
      .axi_ax_t(axi_ax_t),
      .axi_w_t (axi_w_t),
      .axi_b_t (axi_b_t)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (enable),
      .wr_valid     (wr_valid),
      .wr           (wr),
      .wr_ready     (wr_ready),
      .axi_aw_valid (axi_aw_valid),
      .axi_aw       (axi_aw),
      .axi_aw_ready (axi_aw_ready),
      .axi_w_valid  (axi_w_valid),
      .axi_w        (axi_w),
      .axi_w_ready  (axi_w_ready),
      .axi_b_valid  (axi_b_valid),
      .axi_b        (axi_b),
      .axi_b_ready  (axi_b_ready),
      .db_read_valid(db_read_valid),
      .db_read_ready(db_read_ready),
      .db_read_slot (db_read_slot),
      .db_read_data (db_read_data),
      .wdone_valid  (wdone_valid),
      .wdone        (wdone),
      .err_valid    (err_valid[1]),
      .err          (err[1]),
      .aw_sent      (aw_sent)
  );

  always_comb begin
    evt = '0;
    evt.mem_reads = 2'(ar_sent);
    evt.mem_writes = 2'(aw_sent);
  end

endmodule
