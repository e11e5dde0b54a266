// ----------------------------------------------------------------------------
// lgh_update_pipe_resp.sv
// Update pipe U4 registers and U5 responses
// ----------------------------------------------------------------------------

module lgh_update_pipe_resp
  import lgh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // U4 controls and the line read in U2
    input up_u4_t     u4_i,
    input logic       u3_valid_i,
    input utag_t      u3_utag_i,
    input line_data_t u3_rdata_i,

    // U4 registers seen by the pipe
    output logic       u4_busy_o,
    output set_idx_t   u4_set_o,
    output up_dc_wr_t  u4_wr_o,
    output scrub_req_t u4_scrub_req_o,

    // U4 events
    output plru_touch_t  up_dc_touch_u4_o,
    output line_event_t  up_inv_u4_o,
    output set_event_t   up_lost_u4_o,
    output mshr_event_t  up_installed_u4_o,
    output up_sb_done_t  up_sb_done_u4_o,
    output up_evict_t    up_coh_evict_u4_o,
    output fill_update_t up_mshr_fill_upd_u4_o,
    output ecc_event_t   up_regs_event_u4_o,
    output logic         up_lq_scrub_done_u4_o,
    output wp_install_t  up_wp_install_u4_o,

    // U5 responses
    output up_snp_rsp_t up_coh_snp_rsp_u5_o,
    output mshr_event_t up_coh_compack_u5_o,
    output up_amo_rsp_t up_amo_rsp_u5_o
);

  up_u4_t      u4_q;
  utag_t       u4_utag_q;
  line_data_t  u4_rdata_q;
  up_snp_rsp_t u5_snp_q;
  mshr_event_t u5_compack_q;
  up_amo_rsp_t u5_amo_q;

  // --------------------------------------------------------------------------
  // U4 registers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u4_q       <= '0;
      u4_utag_q  <= '0;
      u4_rdata_q <= '0;
    end else begin
      u4_q <= u4_i;
      if (u3_valid_i) begin
        u4_utag_q  <= u3_utag_i;
        u4_rdata_q <= u3_rdata_i;
      end
    end
  end

  assign u4_busy_o             = u4_q.valid;
  assign u4_set_o              = u4_q.set;
  assign u4_wr_o               = u4_q.wr;
  assign u4_scrub_req_o        = u4_q.scrub_req;

  assign up_dc_touch_u4_o      = u4_q.touch;
  assign up_inv_u4_o           = u4_q.inv;
  assign up_lost_u4_o          = u4_q.lost;
  assign up_installed_u4_o     = u4_q.installed;
  assign up_sb_done_u4_o       = u4_q.sb_done;
  assign up_regs_event_u4_o    = u4_q.ecc;
  assign up_lq_scrub_done_u4_o = u4_q.scrub_done;

  // The install of a fill writes the µtag of the way it fills, and an
  // UpgradeAck that keeps its line in place writes no tag and no µtag
  always_comb begin
    up_wp_install_u4_o.valid = u4_q.installed.valid && u4_q.wr.valid && u4_q.wr.tag_we;
    up_wp_install_u4_o.set   = u4_q.wr.set;
    up_wp_install_u4_o.way   = u4_q.wr.way;
    up_wp_install_u4_o.utag  = u4_utag_q;
  end

  always_comb begin
    up_coh_evict_u4_o.valid     = u4_q.evict.valid;
    up_coh_evict_u4_o.wb        = u4_q.evict.wb;
    up_coh_evict_u4_o.line      = u4_q.evict.line;
    up_coh_evict_u4_o.state     = u4_q.evict.state;
    up_coh_evict_u4_o.poison    = u4_q.evict.poison;
    up_coh_evict_u4_o.data      = u4_rdata_q;

    up_mshr_fill_upd_u4_o.valid = u4_q.fill.valid;
    up_mshr_fill_upd_u4_o.line  = u4_q.fill.line;
    up_mshr_fill_upd_u4_o.mask  = u4_q.fill.mask;
    up_mshr_fill_upd_u4_o.data  = u4_q.wr.data;
  end

  // --------------------------------------------------------------------------
  // U5 responses
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u5_snp_q     <= '0;
      u5_compack_q <= '0;
      u5_amo_q     <= '0;
    end else begin
      u5_snp_q.valid <= u4_q.snp.valid;
      if (u4_q.snp.valid) begin
        u5_snp_q.idx     <= u4_q.snp.idx;
        u5_snp_q.msg     <= u4_q.snp.msg;
        u5_snp_q.dirty   <= u4_q.snp.dirty;
        u5_snp_q.poison  <= u4_q.snp.poison;
        u5_snp_q.from_wb <= u4_q.snp.from_wb;
        u5_snp_q.wb      <= u4_q.snp.wb;
        u5_snp_q.data    <= u4_rdata_q;
      end
      u5_compack_q <= u4_q.installed;
      u5_amo_q     <= u4_q.amo;
    end
  end

  assign up_coh_snp_rsp_u5_o = u5_snp_q;
  assign up_coh_compack_u5_o = u5_compack_q;
  assign up_amo_rsp_u5_o     = u5_amo_q;

endmodule
