module bk_port_rsp
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT,
    parameter type rsp_t = bk_eng_rsp_t,
    parameter int unsigned CREDIT_W = 5,
    parameter int unsigned SIDE_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // requests accepted by the ingress
    input  logic                   acc_valid,
    input  logic [BK_ENG_ID_W-1:0] acc_id,
    input  logic [            2:0] acc_count,
    input  logic [            1:0] acc_lowest,
    input  logic                   link_valid,
    input  logic [BK_ENG_ID_W-1:0] link_carrier,
    input  logic [BK_ENG_ID_W-1:0] link_merged,
    input  logic                   side_take,
    output logic                   side_room,
    input  logic                   err_valid,
    input  logic [BK_ENG_ID_W-1:0] err_id,
    input  logic [            1:0] err_sector,
    output logic                   err_room,

    // completions
    input logic    ret_valid,
    input bk_ret_t ret,
    input logic    slot_now,

    // credit for booked return slots, taken by picks and fills
    input  logic [CREDIT_W-1:0] pick_take,
    input  logic                fill_take,
    output logic [CREDIT_W-1:0] credit,
    output logic [         1:0] credit_back,

    // engine response
    output logic rsp_valid,
    output rsp_t rsp,
    input  logic rsp_ready
);

  localparam int unsigned IDS = 1 << BK_ENG_ID_W;
  localparam int unsigned DEPTH = CFG.rsp_depth;
  localparam int unsigned SIDE_W = bk_clog2(SIDE_DEPTH + 1);

  typedef enum logic [1:0] {
    SRC_MAIN,
    SRC_SIDE,
    SRC_ERR
  } source_e;

  typedef struct packed {
    logic [BK_ENG_ID_W-1:0] id;
    logic [1:0]             sector;
    bk_status_e             status;
  } short_t;

  // completions still expected per engine id
  logic [2:0] remaining_q[IDS];
  logic [IDS-1:0] failed_q;
  logic [1:0] lowest_q[IDS];
  logic [IDS-1:0] linked_q;
  logic [BK_ENG_ID_W-1:0] link_q[IDS];

  logic final_beat;
  bk_status_e write_status;
  logic main_valid;
  rsp_t main_beat;
  logic side_push;
  short_t side_beat;

  assign final_beat = remaining_q[ret.eng_id] == 3'd1;
  assign write_status = (failed_q[ret.eng_id] || (ret.status == BK_STATUS_ERR)) ? BK_STATUS_ERR :
      BK_STATUS_OK;
  assign main_valid = ret_valid && (ret.is_read || final_beat);
  assign side_push = ret_valid && !ret.is_read && final_beat && linked_q[ret.eng_id];

  always_comb begin
    main_beat = '0;
    main_beat.id = ret.eng_id;
    main_beat.last = final_beat;
    if (ret.is_read) begin
      main_beat.sector = ret.sector;
      main_beat.status = ret.status;
      main_beat.data   = ret.data;
    end else begin
      main_beat.sector = lowest_q[ret.eng_id];
      main_beat.status = write_status;
    end
    side_beat.id = link_q[ret.eng_id];
    side_beat.sector = lowest_q[ret.eng_id];
    side_beat.status = write_status;
  end

  // Accepts and links are written a cycle late, which keeps the engine handshake off the per-id enables.
  // No completion can name the id in that cycle, because a pick follows the accept and a return follows
  // the pick by four cycles.
  logic acc_valid_q;
  logic [BK_ENG_ID_W-1:0] acc_id_q;
  logic [2:0] acc_count_q;
  logic [1:0] acc_lowest_q;
  logic link_valid_q;
  logic [BK_ENG_ID_W-1:0] link_carrier_q;
  logic [BK_ENG_ID_W-1:0] link_merged_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_q  <= 1'b0;
      link_valid_q <= 1'b0;
    end else begin
      acc_valid_q  <= acc_valid;
      link_valid_q <= link_valid;
    end
  end

  always_ff @(posedge clk) begin
    acc_id_q       <= acc_id;
    acc_count_q    <= acc_count;
    acc_lowest_q   <= acc_lowest;
    link_carrier_q <= link_carrier;
    link_merged_q  <= link_merged;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < IDS; i++) begin
        remaining_q[i] <= '0;
        lowest_q[i] <= '0;
        link_q[i] <= '0;
      end
      failed_q <= '0;
      linked_q <= '0;
    end else begin
      if (ret_valid) begin
        remaining_q[ret.eng_id] <= remaining_q[ret.eng_id] - 3'd1;
        failed_q[ret.eng_id] <= write_status == BK_STATUS_ERR;
        if (final_beat) linked_q[ret.eng_id] <= 1'b0;
      end
      if (acc_valid_q) begin
        remaining_q[acc_id_q] <= acc_count_q;
        failed_q[acc_id_q] <= 1'b0;
        lowest_q[acc_id_q] <= acc_lowest_q;
        linked_q[acc_id_q] <= 1'b0;
      end
      if (link_valid_q) begin
        linked_q[link_carrier_q] <= 1'b1;
        link_q[link_carrier_q]   <= link_merged_q;
      end
    end
  end

  // beat buffers
  logic main_out_valid;
  logic main_out_ready;
  rsp_t main_out;
  logic main_push;
  logic side_out_valid;
  logic side_out_ready;
  short_t side_out;
  logic err_q;
  logic [BK_ENG_ID_W-1:0] err_id_q;
  logic [1:0] err_sector_q;

  logic [$clog2(DEPTH+1)-1:0] main_level;
  logic [$clog2(SIDE_DEPTH+1)-1:0] side_level;
  logic main_in_ready;
  logic side_in_ready;

  bk_fifo #(
      .T    (rsp_t),
      .DEPTH(DEPTH)
  ) u_main (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (main_push),
      .in_ready (main_in_ready),
      .in_data  (main_beat),
      .out_valid(main_out_valid),
      .out_ready(main_out_ready),
      .out_data (main_out),
      .level    (main_level)
  );

  bk_fifo #(
      .T    (short_t),
      .DEPTH(SIDE_DEPTH)
  ) u_side (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (side_push),
      .in_ready (side_in_ready),
      .in_data  (side_beat),
      .out_valid(side_out_valid),
      .out_ready(side_out_ready),
      .out_data (side_out),
      .level    (side_level)
  );

  // output source, held while the engine stalls
  logic hold_q;
  source_e hold_source_q;
  source_e turn_q;
  source_e source;
  logic [2:0] offer;
  logic bypass;

  assign offer = {err_q, side_out_valid, main_out_valid || main_valid};

  // rotating priority from the source after the last one served
  always_comb begin
    source = SRC_MAIN;
    if (hold_q) begin
      source = hold_source_q;
    end else begin
      case (turn_q)
        SRC_SIDE: source = offer[1] ? SRC_SIDE : offer[2] ? SRC_ERR : SRC_MAIN;
        SRC_ERR:  source = offer[2] ? SRC_ERR : offer[0] ? SRC_MAIN : SRC_SIDE;
        default:  source = offer[0] ? SRC_MAIN : offer[1] ? SRC_SIDE : SRC_ERR;
      endcase
    end
  end

  assign rsp_valid = |offer;
  assign bypass = (source == SRC_MAIN) && !main_out_valid;

  // The data bits take the main source from registers alone: a beat of the buffer offers itself in any
  // case, and a returning read without one is served when it would be. This keeps the completion count of
  // the returning id off the select of the 512 data bits. It relies on the data unit driving zero data in a
  // cycle without a read completion, so that other beats still carry zero data.
  logic main_first;
  always_comb begin
    if (hold_q) begin
      main_first = hold_source_q == SRC_MAIN;
    end else begin
      case (turn_q)
        SRC_SIDE: main_first = !offer[1] && !offer[2];
        SRC_ERR:  main_first = !offer[2];
        default:  main_first = 1'b1;
      endcase
    end
  end

  always_comb begin
    rsp = '0;
    case (source)
      SRC_SIDE: begin
        rsp.id = side_out.id;
        rsp.sector = side_out.sector;
        rsp.status = side_out.status;
        rsp.last = 1'b1;
      end
      SRC_ERR: begin
        rsp.id = err_id_q;
        rsp.sector = err_sector_q;
        rsp.status = BK_STATUS_ERR;
        rsp.last = 1'b1;
      end
      default: begin
        rsp = main_out_valid ? main_out : main_beat;
      end
    endcase
    rsp.data = '0;
    if (main_first) rsp.data = main_out_valid ? main_out.data : main_beat.data;
  end

  assign main_out_ready = rsp_ready && (source == SRC_MAIN);
  assign side_out_ready = rsp_ready && (source == SRC_SIDE);
  assign main_push = main_valid && !(bypass && rsp_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
      hold_source_q <= SRC_MAIN;
      turn_q <= SRC_MAIN;
    end else begin
      hold_q <= rsp_valid && !rsp_ready;
      hold_source_q <= source;
      if (rsp_valid && rsp_ready) begin
        turn_q <= (source == SRC_ERR) ? SRC_MAIN : source_e'(32'(source) + 1);
      end
    end
  end

  // error beat register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= 1'b0;
      err_id_q <= '0;
      err_sector_q <= '0;
    end else begin
      if (err_valid) begin
        err_q <= 1'b1;
        err_id_q <= err_id;
        err_sector_q <= err_sector;
      end else if (rsp_ready && (source == SRC_ERR)) begin
        err_q <= 1'b0;
      end
    end
  end

  assign err_room = !err_q;

  // side beats are reserved when a store merges
  logic [SIDE_W-1:0] side_reserved_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_reserved_q <= '0;
    end else begin
      side_reserved_q <= side_reserved_q + SIDE_W'(side_take) - SIDE_W'(side_out_valid && side_out_ready);
    end
  end

  assign side_room = 32'(side_reserved_q) < SIDE_DEPTH;

  // credit
  // The picks' take is registered and subtracted a cycle later, so the late pick path ends at a flop and
  // the credit seen by the arbiter is the same as with an immediate update.
  logic [CREDIT_W-1:0] credit_base_q;
  logic [CREDIT_W-1:0] credit_take_q;
  logic [CREDIT_W-1:0] credit_base;
  logic [CREDIT_W-1:0] credit_take;
  assign credit_take = pick_take + CREDIT_W'(fill_take);
  assign credit_back = 2'(slot_now && !main_valid) + 2'(rsp_valid && rsp_ready && (source == SRC_MAIN));
  assign credit_base = credit + CREDIT_W'(credit_back);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_base_q <= CREDIT_W'(DEPTH);
      credit_take_q <= '0;
    end else begin
      credit_base_q <= credit_base;
      credit_take_q <= credit_take;
    end
  end

  assign credit = credit_base_q - credit_take_q;

`ifndef SYNTHESIS
  a_ret_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !(ret_valid && ret.is_read) |-> ret.data == '0);
  a_data_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> rsp.data === ((source == SRC_MAIN) ? (main_out_valid ? main_out.data : main_beat.data) : '0));
  a_ret_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
    ret_valid |-> !(acc_valid_q && (ret.eng_id == acc_id_q)) &&
    !(link_valid_q && (ret.eng_id == link_carrier_q)));
  a_ret_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> slot_now);
  a_ret_expected :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> remaining_q[ret.eng_id] != '0);
  a_main_room :
  assert property (@(posedge clk) disable iff (!rst_n) main_push |-> main_in_ready);
  a_side_room :
  assert property (@(posedge clk) disable iff (!rst_n) side_push |-> side_in_ready);
  a_err_room :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> !err_q);
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(credit) + 32'(main_level) <= DEPTH);
  a_side_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(side_level) <= 32'(side_reserved_q));
  a_take_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credit_take <= credit);
  a_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && !rsp_ready |=> rsp_valid && $stable(rsp));
`endif

endmodule
