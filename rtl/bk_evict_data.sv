module bk_evict_data
  import bk_pkg::*;
#(
    parameter  bk_cfg_t     CFG     = BK_CFG_DEFAULT,
    localparam int unsigned READERS = 3
) (
    input logic clk,
    input logic rst_n,

    // capture writes
    input logic            [BK_SECTORS-1:0] cap_data_valid,
    input bk_sector_data_t                  cap_data      [BK_SECTORS],

    // victim array reads
    input  logic [              READERS-1:0] rd_valid,
    input  logic [                      1:0] rd_sector[READERS],
    input  logic [bk_clog2(CFG.victims)-1:0] rd_victim[READERS],
    output logic [              READERS-1:0] rd_grant,

    output logic [BK_SECTOR_BITS-1:0] bank_data[BK_SECTORS]
);

  localparam int unsigned VICTIM_IDX_W = bk_clog2(CFG.victims);

  logic                    favor_last;
  logic [  BK_SECTORS-1:0] bank_re;
  logic [VICTIM_IDX_W-1:0] bank_raddr   [BK_SECTORS];
  logic                    shared_clash;

  // reader 0 (snoop data) always wins its bank, and the other two take turns when they clash
  always_comb begin
    rd_grant = rd_valid;
    for (int i = 1; i < READERS; i++) begin
      for (int j = 0; j < i; j++) begin
        if (rd_valid[j] && rd_valid[i] && rd_sector[j] == rd_sector[i]) begin
          if (j == 0 || !(favor_last && i == READERS - 1)) rd_grant[i] = 1'b0;
          else rd_grant[j] = 1'b0;
        end
      end
    end
  end

  // turn between the senders
  always_comb begin
    shared_clash = 1'b0;
    for (int i = 1; i < READERS; i++) begin
      for (int j = 1; j < i; j++) begin
        if (rd_valid[j] && rd_valid[i] && rd_sector[j] == rd_sector[i]) shared_clash = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) favor_last <= 1'b0;
    else if (shared_clash) favor_last <= !favor_last;
  end

  // bank read ports
  always_comb begin
    for (int b = 0; b < BK_SECTORS; b++) begin
      bank_re[b] = 1'b0;
      bank_raddr[b] = '0;
      for (int i = 0; i < READERS; i++) begin
        if (rd_grant[i] && rd_sector[i] == 2'(b)) begin
          bank_re[b] = 1'b1;
          bank_raddr[b] = rd_victim[i];
        end
      end
    end
  end

  for (genvar b = 0; b < BK_SECTORS; b++) begin : g_bank
    bk_ram_2p #(
        .DEPTH(CFG.victims),
        .WIDTH(BK_SECTOR_BITS)
    ) u_ram (
        .clk  (clk),
        .re   (bank_re[b]),
        .raddr(bank_raddr[b]),
        .rdata(bank_data[b]),
        .we   (cap_data_valid[b]),
        .waddr(cap_data[b].tag[VICTIM_IDX_W-1:0]),
        .wdata(cap_data[b].data)
    );
  end

`ifndef SYNTHESIS
  logic [READERS-1:0] bank_readers[BK_SECTORS];

  always_comb begin
    for (int b = 0; b < BK_SECTORS; b++) begin
      for (int i = 0; i < READERS; i++) bank_readers[b][i] = rd_grant[i] && rd_sector[i] == 2'(b);
    end
  end

  for (genvar b = 0; b < BK_SECTORS; b++) begin : g_check
    a_one_reader_per_bank :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_readers[b]));
  end

  a_grant_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_grant & ~rd_valid) == '0);
`endif

endmodule
