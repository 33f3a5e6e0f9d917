package bk_home_tt_pkg;

  import bk_home_pkg::*;

  // entry kinds by global entry number
  typedef enum logic [1:0] {
    BKH_TT_TXN   = 2'd0,
    BKH_TT_EVICT = 2'd1,
    BKH_TT_WB    = 2'd2
  } bkh_tt_kind_e;

  // one sector of an entry
  typedef struct packed {
    // requester, or the record that the sector was handed to, and the sectors of its
    // request, which tell requests of one record apart
    logic [BKH_REC_W-1:0]      rec;
    logic [BKH_SECTORS-1:0]    req_mask;
    // exclusive holder left by the last transaction, whose write-back the sector takes
    // until the next transaction starts
    logic                      owner_valid;
    logic [BKH_AGENT_W-1:0]    owner;
    logic                      grant_need;
    logic                      ack_pend;
    logic                      excl;
    logic                      need_data;
    logic                      flip;
    bkh_snp_op_e               snp_op;
    logic [BKH_AGENTS_MAX-1:0] snp_out;
    logic [BKH_AGENTS_MAX-1:0] snp_sent;
    logic                      mem_if_clean;
    logic                      rd_need;
    logic                      rd_busy;
    logic                      wb_wait;
    logic [BKH_AGENT_W-1:0]    wb_agent;
    logic                      wb_in;
    logic                      have_data;
    logic                      data_err;
    logic                      slot_valid;
    logic                      slot_grant;
    logic                      slot_write;
    logic [BKH_SLOT_W-1:0]     slot;
    logic                      wr_need;
    logic                      wr_busy;
    logic                      wback_owed;
    logic                      wback_need;
    logic [BKH_REC_W-1:0]      wback_rec;
    // a write-back that came while the sector still had a write of its own
    logic                      wb2_valid;
    logic [BKH_SLOT_W-1:0]     wb2_slot;
    logic [BKH_REC_W-1:0]      wb2_rec;
    // wait list of the sector and the hand-over to its oldest waiter
    logic                      handed;
    logic                      waiters;
    logic [BKH_REC_W-1:0]      head;
    logic [BKH_REC_W-1:0]      tail;
  } bkh_tt_sector_t;

  // what the rest of the tables see of one entry
  typedef struct packed {
    logic                                       valid;
    logic [BKH_LINE_W-1:0]                      line;
    logic [BKH_SECTORS-1:0]                     open;
    logic [BKH_SECTORS-1:0]                     busy;
    logic [BKH_SECTORS-1:0]                     held;
    logic [BKH_SECTORS-1:0]                     handed;
    logic [BKH_SECTORS-1:0]                     hand_req;
    logic [BKH_SECTORS-1:0][BKH_REC_W-1:0]      rec;
    logic [BKH_SECTORS-1:0][BKH_REC_W-1:0]      head;
    logic [BKH_SECTORS-1:0][BKH_REC_W-1:0]      tail;
    logic [BKH_SECTORS-1:0]                     waiters;
    logic [BKH_SECTORS-1:0][BKH_AGENTS_MAX-1:0] wb_from;
    logic [BKH_SECTORS-1:0]                     wback_owed;
    logic [BKH_SECTORS-1:0][BKH_REC_W-1:0]      wback_rec;
    logic [BKH_WAY_W-1:0]                       way;
    logic                                       idle;
  } bkh_tt_view_t;

  // a request on an entry list or a way list
  typedef struct packed {
    logic [BKH_REC_W-1:0]   rec;
    logic [BKH_SECTORS-1:0] mask;
  } bkh_tt_waiter_t;

  // snoop candidate of an entry for one agent
  typedef struct packed {
    logic [BKH_SECTORS-1:0] mask;
    bkh_snp_op_e            op;
  } bkh_tt_snp_cand_t;

  function automatic logic [BKH_REC_W-1:0] bkh_tt_rec(input logic [BKH_AGENT_W-1:0] agent,
                                                      input logic [BKH_TXN_W-1:0] txn);
    return {agent, txn};
  endfunction

  // lowest set sector of a mask
  function automatic logic [1:0] bkh_tt_first(input logic [BKH_SECTORS-1:0] mask);
    logic [1:0] sector;
    sector = 2'd0;
    for (int s = BKH_SECTORS - 1; s >= 0; s--) begin
      if (mask[s]) sector = 2'(s);
    end
    return sector;
  endfunction

endpackage
