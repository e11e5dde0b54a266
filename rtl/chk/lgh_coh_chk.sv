// ----------------------------------------------------------------------------
// lgh_coh_chk.sv
// Coherence controller assertions
// ----------------------------------------------------------------------------

// Assertions read single fields of wide structs and sample the reset
// synchronously in disable iff, which lint would otherwise report.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lgh_coh_chk
  import lgh_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          coh_home_req_valid_o,
    input home_req_t                     coh_home_req_o,
    input logic         [ REQ_CLS_N-1:0] home_coh_req_credit_i,
    input logic                          home_coh_snp_valid_i,
    input home_snp_t                     home_coh_snp_i,
    input logic                          coh_home_snp_credit_o,
    input logic                          home_coh_rspi_valid_i,
    input home_rspi_t                    home_coh_rspi_i,
    input logic                          coh_home_rspi_credit_o,
    input logic                          coh_home_rspo_valid_o,
    input home_rspo_t                    coh_home_rspo_o,
    input logic         [RSPO_CLS_N-1:0] home_coh_rspo_credit_i,
    input logic                          mshr_coh_req_valid_i,
    input home_req_t                     mshr_coh_req_i,
    input logic                          coh_mshr_req_ready_o,
    input logic                          coh_mshr_rspi_valid_o,
    input mshr_event_t                   coh_mshr_compack_o,
    input logic                          coh_up_snp_valid_o,
    input coh_snp_t                      coh_up_snp_o,
    input logic                          up_coh_snp_ready_i,
    input up_snp_rsp_t                   up_coh_snp_rsp_u5_i,
    input up_reserve_t                   up_coh_reserve_u0_i,
    input coh_reserve_t                  coh_up_reserve_u0_o,
    input wb_release_t                   up_coh_wb_release_u3_i,
    input up_evict_t                     up_coh_evict_u4_i,
    input mshr_event_t                   up_coh_compack_u5_i,
    input line_event_t                   up_coh_victim_u2_i,
    input wb_match_t                     coh_up_wb_match_u3_o,
    input wb_lines_t                     coh_wb_lines_o,
    input logic                          coh_wb_retire_o,
    input amo_hold_t                     amo_coh_hold_i,
    input line_event_t                   coh_amo_snp_wait_o,
    input logic         [  CREDIT_W-1:0] get_credit_q,
    input logic         [  CREDIT_W-1:0] put_credit_q,
    input logic                          reserve_put,
    input logic                          reserve_compack,
    input logic                          get_send,
    // Snoop buffer and writeback buffer internals
    input logic         [     SNP_N-1:0] snoop_free,
    input logic         [     SNP_N-1:0] snoop_waiting,
    input line_addr_t                    snoop_line            [SNP_N],
    input snp_idx_t                      snoop_alloc_idx,
    input logic                          snoop_first_beat,
    input snp_idx_t                      snoop_first_idx,
    input logic         [      WB_N-1:0] wb_free,
    input logic                          wb_reserve_u2_valid,
    input wb_idx_t                       wb_reserve_u2,
    input logic                          wb_snoop_u5_valid,
    input wb_idx_t                       wb_snoop_u5
);

  // verilog_format: off
  localparam int unsigned AGE_W        = $clog2(SNOOP_BOUND + 2);
  localparam int unsigned HOME_W       = CREDIT_W + 1;
  localparam int unsigned CREDIT_MAX   = (1 << CREDIT_W) - 1;
  localparam int unsigned COMPACK_WAIT = 5;
  // verilog_format: on

  typedef struct packed {
    logic       open;
    rspo_msg_e  msg;
    line_addr_t line;
    home_tag_t  tag;
  } message_t;

  // Credits held on each side, counted at the ports
  logic       [    HOME_W-1:0] snoop_home_q;
  logic       [    HOME_W-1:0] rspi_home_q;
  logic       [    HOME_W-1:0] get_held_q;
  logic       [    HOME_W-1:0] put_held_q;
  logic       [    HOME_W-1:0] rspo_held_q      [RSPO_CLS_N];
  logic                        rspo_first;
  rspo_cls_e                   rspo_class;
  logic       [RSPO_CLS_N-1:0] rspo_first_class;

  // Snoop ages
  logic       [     SNP_N-1:0] snoop_pending_q;
  logic       [     AGE_W-1:0] snoop_age_q      [     SNP_N];

  // Outstanding Gets and Puts, and CompAcks not yet on the wires
  logic       [    MSHR_N-1:0] get_open_q;
  line_addr_t                  get_line_q       [    MSHR_N];
  logic       [    MSHR_N-1:0] compack_owed_q;
  line_addr_t                  compack_line_q   [    MSHR_N];
  logic                        compack_out;
  logic       [      WB_N-1:0] put_open_q;
  logic                        put_on_wire;
  logic                        rspi_put_ack;

  // Messages in progress per response-out class
  message_t                    message_q        [RSPO_CLS_N];

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |->
                   !coh_home_req_valid_o && !coh_home_rspo_valid_o && !coh_home_snp_credit_o &&
                   !coh_home_rspi_credit_o && !coh_up_snp_valid_o && !coh_mshr_rspi_valid_o &&
                   !coh_mshr_req_ready_o && !coh_wb_retire_o);

  // --------------------------------------------------------------------------
  // Credits
  // --------------------------------------------------------------------------

  assign rspo_first  = coh_home_rspo_valid_o && !coh_home_rspo_o.beat;
  assign put_on_wire = coh_home_req_valid_o && coh_home_req_o.msg[2];

  always_comb begin
    case (coh_home_rspo_o.msg)
      RSPO_COMP_ACK: rspo_class = RSPO_CLS_COMPACK;
      RSPO_WB_DATA:  rspo_class = RSPO_CLS_WB;
      default:       rspo_class = RSPO_CLS_SNOOP;
    endcase
    rspo_first_class = '0;
    rspo_first_class[rspo_class] = rspo_first;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_home_q <= '0;
      rspi_home_q  <= '0;
      get_held_q   <= '0;
      put_held_q   <= '0;
      for (int cls = 0; cls < RSPO_CLS_N; cls++) begin
        rspo_held_q[cls] <= '0;
      end
    end else begin
      snoop_home_q <= snoop_home_q + HOME_W'(coh_home_snp_credit_o) - HOME_W'(home_coh_snp_valid_i);
      rspi_home_q <= rspi_home_q + HOME_W'(coh_home_rspi_credit_o) -
          HOME_W'(home_coh_rspi_valid_i && !home_coh_rspi_i.beat);
      get_held_q <= get_held_q + HOME_W'(home_coh_req_credit_i[REQ_CLS_GET]) -
          HOME_W'(coh_home_req_valid_o && !coh_home_req_o.msg[2]);
      put_held_q <= put_held_q + HOME_W'(home_coh_req_credit_i[REQ_CLS_PUT]) - HOME_W'(put_on_wire);
      for (int cls = 0; cls < RSPO_CLS_N; cls++) begin
        rspo_held_q[cls] <= rspo_held_q[cls] + HOME_W'(home_coh_rspo_credit_i[cls]) -
            HOME_W'(rspo_first_class[cls]);
      end
    end
  end

  // The home sends only with a credit
  a_snoop_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   home_coh_snp_valid_i |-> snoop_home_q != '0);

  a_snoop_buffer_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snoop_home_q <= HOME_W'(SNP_CREDITS));

  a_snoop_entry_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   home_coh_snp_valid_i |-> snoop_free != '0);

  a_rspi_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   home_coh_rspi_valid_i && !home_coh_rspi_i.beat |-> rspi_home_q != '0);

  a_rspi_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rspi_home_q <= HOME_W'(RSPI_CREDITS));

  // The block sends only with a credit
  a_get_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   coh_home_req_valid_o && !coh_home_req_o.msg[2] |-> get_held_q != '0);

  a_put_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) put_on_wire |-> put_held_q != '0);

  a_rspo_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rspo_first |-> rspo_held_q[rspo_class] != '0);

  a_get_counter :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   home_coh_req_credit_i[REQ_CLS_GET] && !get_send |->
                   get_credit_q != CREDIT_W'(CREDIT_MAX));

  a_put_counter :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (home_coh_req_credit_i[REQ_CLS_PUT] || up_coh_wb_release_u3_i.valid) &&
                   !reserve_put |-> put_credit_q != CREDIT_W'(CREDIT_MAX));

  a_put_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) put_held_q <= HOME_W'(CREDIT_MAX));

  // --------------------------------------------------------------------------
  // Request channel
  // --------------------------------------------------------------------------

  a_get_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mshr_coh_req_valid_i && !coh_mshr_req_ready_o |=>
                   mshr_coh_req_valid_i && $stable(
      mshr_coh_req_i
  ));

  a_get_request_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mshr_coh_req_valid_i |-> !mshr_coh_req_i.msg[2]);

  // One transaction per line, seen from the port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      get_open_q <= '0;
      put_open_q <= '0;
    end else begin
      if (get_send) begin
        get_open_q[mshr_coh_req_i.txn[MSHR_IDX_W-1:0]] <= 1'b1;
        get_line_q[mshr_coh_req_i.txn[MSHR_IDX_W-1:0]] <= mshr_coh_req_i.line;
      end
      if (up_coh_compack_u5_i.valid) begin
        get_open_q[up_coh_compack_u5_i.mshr] <= 1'b0;
      end
      if (put_on_wire) begin
        put_open_q[coh_home_req_o.txn[WB_IDX_W-1:0]] <= 1'b1;
      end
      if (rspi_put_ack) begin
        put_open_q[home_coh_rspi_i.txn[WB_IDX_W-1:0]] <= 1'b0;
      end
    end
  end

  assign rspi_put_ack = home_coh_rspi_valid_i && (home_coh_rspi_i.msg == RSPI_PUT_ACK);

  // A transaction holds its index and its line until its CompAck is on the
  // wires, also after the install
  assign compack_out  = coh_home_rspo_valid_o && (coh_home_rspo_o.msg == RSPO_COMP_ACK);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compack_owed_q <= '0;
    end else begin
      if (compack_out) begin
        compack_owed_q[coh_home_rspo_o.tag[MSHR_IDX_W-1:0]] <= 1'b0;
      end
      if (up_coh_compack_u5_i.valid) begin
        compack_owed_q[up_coh_compack_u5_i.mshr] <= 1'b1;
        compack_line_q[up_coh_compack_u5_i.mshr] <= up_coh_compack_u5_i.line;
      end
    end
  end

  a_compack_sent_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   coh_mshr_compack_o.valid == compack_out &&
                   (!compack_out || (coh_mshr_compack_o.line == coh_home_rspo_o.line &&
                                     home_tag_t'(coh_mshr_compack_o.mshr) == coh_home_rspo_o.tag)));

  for (genvar mshr = 0; mshr < MSHR_N; mshr++) begin : g_get
    a_compack_owed_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     up_coh_compack_u5_i.valid &&
                     (up_coh_compack_u5_i.mshr == mshr_idx_t'(mshr)) |-> !compack_owed_q[mshr]);

    a_get_after_compack_index :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     get_send && compack_owed_q[mshr] |-> mshr_coh_req_i.txn != txn_id_t'(mshr));

    a_get_after_compack_line :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     get_send && compack_owed_q[mshr] |->
                     mshr_coh_req_i.line != compack_line_q[mshr]);

    a_get_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     get_send && get_open_q[mshr] |-> mshr_coh_req_i.txn != txn_id_t'(mshr));

    a_get_line_unique :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     get_send && get_open_q[mshr] |-> mshr_coh_req_i.line != get_line_q[mshr]);

    a_victim_not_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     up_coh_victim_u2_i.valid && get_open_q[mshr] |->
                     up_coh_victim_u2_i.line != get_line_q[mshr]);
  end

  for (genvar wb = 0; wb < WB_N; wb++) begin : g_wb
    a_get_not_written_back :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     get_send && coh_wb_lines_o.valid[wb] |->
                     mshr_coh_req_i.line != coh_wb_lines_o.line[wb]);

    for (genvar other = wb + 1; other < WB_N; other++) begin : g_other
      a_wb_lines_unique :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       coh_wb_lines_o.valid[wb] && coh_wb_lines_o.valid[other] |->
                       coh_wb_lines_o.line[wb] != coh_wb_lines_o.line[other]);
    end

    a_put_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     put_on_wire && (coh_home_req_o.txn == txn_id_t'(wb)) |-> !put_open_q[wb]);

    a_put_ack_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     rspi_put_ack && (home_coh_rspi_i.txn == txn_id_t'(wb)) |-> put_open_q[wb]);
  end

  // --------------------------------------------------------------------------
  // Writeback buffer
  // --------------------------------------------------------------------------

  a_reserve_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   coh_up_reserve_u0_o.granted && up_coh_reserve_u0_i.wb |->
                   wb_free[coh_up_reserve_u0_o.wb]);

  a_reserve_put_with_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   up_coh_reserve_u0_i.put |-> up_coh_reserve_u0_i.wb);

  a_victim_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   up_coh_victim_u2_i.valid |-> wb_reserve_u2_valid);

  a_release_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) up_coh_wb_release_u3_i.valid |-> $past(
      wb_reserve_u2_valid
  ) && (up_coh_wb_release_u3_i.wb == $past(
      wb_reserve_u2
  )));

  a_evict_listed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   up_coh_evict_u4_i.valid |->
                   coh_wb_lines_o.valid[up_coh_evict_u4_i.wb] &&
                   (coh_wb_lines_o.line[up_coh_evict_u4_i.wb] == up_coh_evict_u4_i.line) &&
                   (up_coh_evict_u4_i.state != COH_I));

  a_snoop_answer_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   up_coh_snp_rsp_u5_i.valid && up_coh_snp_rsp_u5_i.from_wb |->
                   wb_snoop_u5_valid && (wb_snoop_u5 == up_coh_snp_rsp_u5_i.wb));

  a_retire_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) coh_wb_retire_o |-> $past(
      coh_wb_lines_o.valid
  ) != '0);

  a_compack_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   reserve_compack |-> ##COMPACK_WAIT up_coh_compack_u5_i.valid);

  // --------------------------------------------------------------------------
  // Snoops
  // --------------------------------------------------------------------------

  a_held_line_not_presented :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   coh_up_snp_valid_o && amo_coh_hold_i.valid |->
                   coh_up_snp_o.line != amo_coh_hold_i.line);

  a_wait_names_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   coh_amo_snp_wait_o.valid |-> coh_amo_snp_wait_o.line == amo_coh_hold_i.line);

  // Arrival to the first beat on the wire, which leaves a cycle after its
  // selection.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_pending_q <= '0;
      for (int entry = 0; entry < SNP_N; entry++) begin
        snoop_age_q[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < SNP_N; entry++) begin
        if (home_coh_snp_valid_i && (snoop_alloc_idx == snp_idx_t'(entry))) begin
          snoop_pending_q[entry] <= 1'b1;
          snoop_age_q[entry]     <= AGE_W'(1);
        end else if (snoop_first_beat && (snoop_first_idx == snp_idx_t'(entry))) begin
          snoop_pending_q[entry] <= 1'b0;
        end else if (snoop_pending_q[entry] && (snoop_age_q[entry] != '1)) begin
          snoop_age_q[entry] <= snoop_age_q[entry] + 1'b1;
        end
      end
    end
  end

  for (genvar entry = 0; entry < SNP_N; entry++) begin : g_snoop
    a_snoop_latency :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     snoop_pending_q[entry] |-> snoop_age_q[entry] < AGE_W'(SNOOP_BOUND));

    // A reservation holds a snoop off for at most LR_HOLD_CYCLES counted from
    // its arrival, so the last held cycle has age LR_HOLD_CYCLES.
    a_lr_hold_from_arrival :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     snoop_waiting[entry] && amo_coh_hold_i.valid && amo_coh_hold_i.lr &&
                     (amo_coh_hold_i.line == snoop_line[entry]) |->
                     snoop_age_q[entry] <= AGE_W'(LR_HOLD_CYCLES));

    c_lr_hold_limit :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
                    snoop_waiting[entry] && amo_coh_hold_i.valid && amo_coh_hold_i.lr &&
                    (amo_coh_hold_i.line == snoop_line[entry]) &&
                    (snoop_age_q[entry] == AGE_W'(LR_HOLD_CYCLES)));

    a_first_beat_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     snoop_first_beat && (snoop_first_idx == snp_idx_t'(entry)) |->
                     snoop_pending_q[entry]);
  end

  // --------------------------------------------------------------------------
  // Response-out beats
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int cls = 0; cls < RSPO_CLS_N; cls++) begin
        message_q[cls] <= '0;
      end
    end else if (coh_home_rspo_valid_o) begin
      message_q[rspo_class].open <= !coh_home_rspo_o.beat &&
          ((coh_home_rspo_o.msg == RSPO_SNOOP_DATA) || (coh_home_rspo_o.msg == RSPO_WB_DATA));
      message_q[rspo_class].msg <= coh_home_rspo_o.msg;
      message_q[rspo_class].line <= coh_home_rspo_o.line;
      message_q[rspo_class].tag <= coh_home_rspo_o.tag;
    end
  end

  a_rspo_first_beat_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rspo_first |-> !message_q[rspo_class].open);

  a_rspo_second_beat_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   coh_home_rspo_valid_o && coh_home_rspo_o.beat |->
                   message_q[rspo_class].open &&
                   (message_q[rspo_class].msg == coh_home_rspo_o.msg) &&
                   (message_q[rspo_class].line == coh_home_rspo_o.line) &&
                   (message_q[rspo_class].tag == coh_home_rspo_o.tag));

  a_rspo_message_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   coh_home_rspo_valid_o |-> coh_home_rspo_o.msg <= RSPO_WB_DATA);

  a_snoop_data_back_to_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rspo_first && (coh_home_rspo_o.msg == RSPO_SNOOP_DATA) |=>
                   coh_home_rspo_valid_o && coh_home_rspo_o.beat &&
                   (coh_home_rspo_o.msg == RSPO_SNOOP_DATA));

  c_snoop_from_writeback :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  up_coh_snp_rsp_u5_i.valid && up_coh_snp_rsp_u5_i.from_wb);

  c_wb_data_split_by_snoop :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  message_q[RSPO_CLS_WB].open && coh_home_rspo_valid_o &&
                  (rspo_class == RSPO_CLS_SNOOP));

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lgh_coh lgh_coh_chk u_lgh_coh_chk (
    .*,
    .snoop_free         (u_snoop.entry_free),
    .snoop_waiting      (u_snoop.entry_waiting),
    .snoop_line         (u_snoop.line_q),
    .snoop_alloc_idx    (u_snoop.alloc_idx),
    .snoop_first_beat   (u_snoop.first_beat),
    .snoop_first_idx    (u_snoop.send_idx),
    .wb_free            (u_wb.entry_free),
    .wb_reserve_u2_valid(u_wb.reserve_u2_q.valid),
    .wb_reserve_u2      (u_wb.reserve_u2_q.wb),
    .wb_snoop_u5_valid  (u_wb.snoop_u5_q.valid),
    .wb_snoop_u5        (u_wb.snoop_u5_q.wb)
);
