// ----------------------------------------------------------------------------
// lgh_coh.sv
// Coherence controller for the home node port
// ----------------------------------------------------------------------------

module lgh_coh
  import lgh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Home node
    output logic                        coh_home_req_valid_o,
    output home_req_t                   coh_home_req_o,
    input  logic       [ REQ_CLS_N-1:0] home_coh_req_credit_i,
    input  logic                        home_coh_snp_valid_i,
    input  home_snp_t                   home_coh_snp_i,
    output logic                        coh_home_snp_credit_o,
    input  logic                        home_coh_rspi_valid_i,
    input  home_rspi_t                  home_coh_rspi_i,
    output logic                        coh_home_rspi_credit_o,
    output logic                        coh_home_rspo_valid_o,
    output home_rspo_t                  coh_home_rspo_o,
    input  logic       [RSPO_CLS_N-1:0] home_coh_rspo_credit_i,

    // MSHR file
    input  logic        mshr_coh_req_valid_i,
    input  home_req_t   mshr_coh_req_i,
    output logic        coh_mshr_req_ready_o,
    output logic        coh_mshr_rspi_valid_o,
    output home_rspi_t  coh_mshr_rspi_o,
    output mshr_event_t coh_mshr_compack_o,

    // Update pipe
    output logic         coh_up_snp_valid_o,
    output coh_snp_t     coh_up_snp_o,
    input  logic         up_coh_snp_ready_i,
    input  up_snp_rsp_t  up_coh_snp_rsp_u5_i,
    input  up_reserve_t  up_coh_reserve_u0_i,
    output coh_reserve_t coh_up_reserve_u0_o,
    input  wb_release_t  up_coh_wb_release_u3_i,
    input  up_evict_t    up_coh_evict_u4_i,
    input  mshr_event_t  up_coh_compack_u5_i,
    input  line_event_t  up_coh_wb_lookup_u2_i,
    input  line_event_t  up_coh_victim_u2_i,
    output wb_match_t    coh_up_wb_match_u3_o,

    // Requesters
    output wb_lines_t coh_wb_lines_o,
    output logic      coh_wb_retire_o,

    // Atomics
    input  amo_hold_t   amo_coh_hold_i,
    output line_event_t coh_amo_snp_wait_o
);

  // verilog_format: off
  localparam int unsigned RSPI_OWED_W = $clog2(RSPI_CREDITS + 1);
  // verilog_format: on

  // Reservation
  logic                         wb_free_valid;
  wb_idx_t                      wb_free_idx;
  logic                         compack_ready;
  logic                         reserve_any;
  logic                         reserve_wb;
  logic                         reserve_put;
  logic                         reserve_compack;

  // Request channel
  logic       [   CREDIT_W-1:0] get_credit_q;
  logic       [   CREDIT_W-1:0] put_credit_q;
  logic                         put_turn_q;
  logic                         put_valid;
  home_req_t                    put_req;
  logic                         get_send;
  logic                         put_send;
  logic                         req_valid_q;
  home_req_t                    req_q;

  // Response-in channel
  logic                         rspi_valid_q;
  home_rspi_t                   rspi_q;
  logic                         put_ack_valid;
  wb_idx_t                      put_ack_wb;
  logic                         rspi_last;
  logic       [RSPI_OWED_W-1:0] rspi_owed_q;
  logic       [RSPI_OWED_W-1:0] rspi_owed_total;
  logic                         rspi_credit_q;

  // Writeback entry read by a snoop answer
  logic                         wb_snoop_answer;
  logic                         wb_owner;
  logic                         wb_dirty;
  logic                         wb_poison;
  line_data_t                   wb_data;

  // Response-out sources
  logic                         snoop_beat_valid;
  home_rspo_t                   snoop_beat;
  logic                         wb_beat_valid;
  home_rspo_t                   wb_beat;
  logic                         wb_beat_taken;

  // --------------------------------------------------------------------------
  // U0 reservation
  // --------------------------------------------------------------------------

  // Every resource asked for is granted together, or none is
  assign reserve_any = up_coh_reserve_u0_i.wb || up_coh_reserve_u0_i.put ||
      up_coh_reserve_u0_i.compack;

  assign coh_up_reserve_u0_o.granted = reserve_any &&
      (!up_coh_reserve_u0_i.wb || wb_free_valid) &&
      (!up_coh_reserve_u0_i.put || (put_credit_q != '0)) &&
      (!up_coh_reserve_u0_i.compack || compack_ready);
  assign coh_up_reserve_u0_o.wb = wb_free_idx;

  assign reserve_wb = coh_up_reserve_u0_o.granted && up_coh_reserve_u0_i.wb;
  assign reserve_put = coh_up_reserve_u0_o.granted && up_coh_reserve_u0_i.put;
  assign reserve_compack = coh_up_reserve_u0_o.granted && up_coh_reserve_u0_i.compack;

  // --------------------------------------------------------------------------
  // Request channel
  // --------------------------------------------------------------------------

  // Gets and Puts alternate when both wait. A Put spent its credit in U0.
  assign coh_mshr_req_ready_o = (get_credit_q != '0) && !(put_valid && put_turn_q);
  assign get_send = mshr_coh_req_valid_i && coh_mshr_req_ready_o;
  assign put_send = put_valid && !get_send;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      get_credit_q <= '0;
    end else if (home_coh_req_credit_i[REQ_CLS_GET] || get_send) begin
      get_credit_q <= get_credit_q + CREDIT_W'(home_coh_req_credit_i[REQ_CLS_GET]) -
          CREDIT_W'(get_send);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      put_credit_q <= '0;
    end else if (home_coh_req_credit_i[REQ_CLS_PUT] || up_coh_wb_release_u3_i.valid || reserve_put)
    begin
      put_credit_q <= put_credit_q + CREDIT_W'(home_coh_req_credit_i[REQ_CLS_PUT]) +
          CREDIT_W'(up_coh_wb_release_u3_i.valid) - CREDIT_W'(reserve_put);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      put_turn_q <= 1'b0;
    end else if (get_send || put_send) begin
      put_turn_q <= get_send;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else begin
      req_valid_q <= get_send || put_send;
      if (get_send) begin
        req_q <= mshr_coh_req_i;
      end else if (put_send) begin
        req_q <= put_req;
      end
    end
  end

  assign coh_home_req_valid_o = req_valid_q;
  assign coh_home_req_o       = req_q;

  // --------------------------------------------------------------------------
  // Response-in channel
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rspi_valid_q <= 1'b0;
      rspi_q       <= '0;
    end else begin
      rspi_valid_q <= home_coh_rspi_valid_i;
      if (home_coh_rspi_valid_i) begin
        rspi_q <= home_coh_rspi_i;
      end
    end
  end

  assign coh_mshr_rspi_valid_o = rspi_valid_q && (rspi_q.msg != RSPI_PUT_ACK);
  assign coh_mshr_rspi_o       = rspi_q;
  assign put_ack_valid         = rspi_valid_q && (rspi_q.msg == RSPI_PUT_ACK);
  assign put_ack_wb            = rspi_q.txn[WB_IDX_W-1:0];

  // One credit per message, returned after its last beat. The flop resets to
  // 1 so that the first credit leaves in the first cycle after reset.
  assign rspi_last             = rspi_valid_q && ((rspi_q.msg != RSPI_DATA) || rspi_q.beat);
  assign rspi_owed_total       = rspi_owed_q + RSPI_OWED_W'(rspi_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rspi_owed_q   <= RSPI_OWED_W'(RSPI_CREDITS - 1);
      rspi_credit_q <= 1'b1;
    end else begin
      rspi_credit_q <= (rspi_owed_total != '0);
      rspi_owed_q   <= rspi_owed_total - RSPI_OWED_W'(rspi_owed_total != '0);
    end
  end

  assign coh_home_rspi_credit_o = rspi_credit_q && rst_ni;

  // --------------------------------------------------------------------------
  // Snoop buffer
  // --------------------------------------------------------------------------

  lgh_coh_snoop u_snoop (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .home_coh_snp_valid_i (home_coh_snp_valid_i),
      .home_coh_snp_i       (home_coh_snp_i),
      .coh_home_snp_credit_o(coh_home_snp_credit_o),
      .credit_i             (home_coh_rspo_credit_i[RSPO_CLS_SNOOP]),
      .coh_up_snp_valid_o   (coh_up_snp_valid_o),
      .coh_up_snp_o         (coh_up_snp_o),
      .up_coh_snp_ready_i   (up_coh_snp_ready_i),
      .up_coh_snp_rsp_u5_i  (up_coh_snp_rsp_u5_i),
      .wb_owner_i           (wb_owner),
      .wb_dirty_i           (wb_dirty),
      .wb_poison_i          (wb_poison),
      .wb_data_i            (wb_data),
      .amo_coh_hold_i       (amo_coh_hold_i),
      .coh_amo_snp_wait_o   (coh_amo_snp_wait_o),
      .beat_valid_o         (snoop_beat_valid),
      .beat_o               (snoop_beat)
  );

  // --------------------------------------------------------------------------
  // Writeback buffer
  // --------------------------------------------------------------------------

  assign wb_snoop_answer = up_coh_snp_rsp_u5_i.valid && up_coh_snp_rsp_u5_i.from_wb;

  lgh_coh_wb u_wb (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .reserve_take_i        (reserve_wb),
      .free_valid_o          (wb_free_valid),
      .free_idx_o            (wb_free_idx),
      .up_coh_wb_release_u3_i(up_coh_wb_release_u3_i),
      .up_coh_victim_u2_i    (up_coh_victim_u2_i),
      .up_coh_evict_u4_i     (up_coh_evict_u4_i),
      .up_coh_wb_lookup_u2_i (up_coh_wb_lookup_u2_i),
      .coh_up_wb_match_u3_o  (coh_up_wb_match_u3_o),
      .snoop_answer_valid_i  (wb_snoop_answer),
      .snoop_answer_wb_i     (up_coh_snp_rsp_u5_i.wb),
      .snoop_owner_o         (wb_owner),
      .snoop_dirty_o         (wb_dirty),
      .snoop_poison_o        (wb_poison),
      .snoop_data_o          (wb_data),
      .coh_wb_lines_o        (coh_wb_lines_o),
      .coh_wb_retire_o       (coh_wb_retire_o),
      .put_valid_o           (put_valid),
      .put_o                 (put_req),
      .put_taken_i           (put_send),
      .put_ack_valid_i       (put_ack_valid),
      .put_ack_wb_i          (put_ack_wb),
      .credit_i              (home_coh_rspo_credit_i[RSPO_CLS_WB]),
      .beat_valid_o          (wb_beat_valid),
      .beat_o                (wb_beat),
      .beat_taken_i          (wb_beat_taken)
  );

  // --------------------------------------------------------------------------
  // Response-out channel
  // --------------------------------------------------------------------------

  lgh_coh_rspo u_rspo (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .credit_i             (home_coh_rspo_credit_i[RSPO_CLS_COMPACK]),
      .compack_ready_o      (compack_ready),
      .compack_reserve_i    (reserve_compack),
      .up_coh_compack_u5_i  (up_coh_compack_u5_i),
      .snoop_valid_i        (snoop_beat_valid),
      .snoop_beat_i         (snoop_beat),
      .wb_valid_i           (wb_beat_valid),
      .wb_beat_i            (wb_beat),
      .wb_taken_o           (wb_beat_taken),
      .coh_home_rspo_valid_o(coh_home_rspo_valid_o),
      .coh_home_rspo_o      (coh_home_rspo_o),
      .compack_sent_o       (coh_mshr_compack_o)
  );

endmodule
