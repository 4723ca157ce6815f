module pnf_stream_if
  import pnf_pkg::*;
#(
  parameter int unsigned MAX_PAGES = STREAM_NUM_CH * BUFS_PER_CH,
  localparam int unsigned DESC_BITS = $bits(pnf_desc_t),
  localparam int unsigned CQE_BITS = $bits(pnf_cqe_t),
  localparam int unsigned TUSER_W = TAG_W + 1 + SLOT_W
) (
  input logic clk,
  input logic rst_n,

  input logic cfg_init_done,

  // command stream
  input  logic                 s_cmd_tvalid,
  output logic                 s_cmd_tready,
  input  logic [DESC_BITS-1:0] s_cmd_tdata,

  // write-data stream
  input  logic                 s_wdata_tvalid,
  output logic                 s_wdata_tready,
  input  logic [WORD_BITS-1:0] s_wdata_tdata,
  /* verilator lint_off UNUSEDSIGNAL */
  // pages are counted in beats, only the bound checker looks at tlast
  input  logic                 s_wdata_tlast,
  /* verilator lint_on UNUSEDSIGNAL */

  // read-data stream
  output logic                 m_rdata_tvalid,
  input  logic                 m_rdata_tready,
  output logic [WORD_BITS-1:0] m_rdata_tdata,
  output logic [TUSER_W-1:0]   m_rdata_tuser,
  output logic                 m_rdata_tlast,

  // completion stream
  output logic                m_cmpl_tvalid,
  input  logic                m_cmpl_tready,
  output logic [CQE_BITS-1:0] m_cmpl_tdata,

  // front end
  output logic      host_fe_desc_valid,
  input  logic      fe_host_desc_ready,
  output pnf_desc_t host_fe_desc,
  input  logic      fe_host_cqe_valid,
  output logic      host_fe_cqe_ready,
  input  pnf_cqe_t  fe_host_cqe,
  output logic             host_fe_free_valid,
  output logic [TAG_W-1:0] host_fe_free_tag,

  // host memory port of the data mover
  input  logic            dmover_hmem_ar_valid,
  output logic            hmem_dmover_ar_ready,
  input  pnf_hmem_req_t   dmover_hmem_ar,
  output logic            hmem_dmover_r_valid,
  input  logic            dmover_hmem_r_ready,
  output pnf_hmem_rdata_t hmem_dmover_r,
  input  logic            dmover_hmem_aw_valid,
  output logic            hmem_dmover_aw_ready,
  input  pnf_hmem_req_t   dmover_hmem_aw,
  input  logic            dmover_hmem_w_valid,
  output logic            hmem_dmover_w_ready,
  input  pnf_hmem_wdata_t dmover_hmem_w,
  output logic            hmem_dmover_b_valid,
  input  logic            dmover_hmem_b_ready,
  output pnf_hmem_wresp_t hmem_dmover_b
);

  typedef enum logic {
    CMPL_SEL_ENTRY   = 1'b0,
    CMPL_SEL_REQUEST = 1'b1
  } cmpl_sel_e;

  logic             cmd_valid_q;
  pnf_desc_t        cmd_q;
  logic             skid_valid_q;
  pnf_desc_t        skid_q;
  pnf_desc_t        cmd_in;
  logic             cmd_fire;
  logic             cmd_leave;
  logic             cmd_load;

  logic             wdata_cmpl_req_valid;
  logic             cmpl_wdata_req_ready;
  logic [TAG_W-1:0] wdata_cmpl_req_tag;
  logic [CID_W-1:0] wdata_cmpl_req_cid;
  pnf_cqe_t         request_entry;
  cmpl_sel_e        cmpl_sel_q;
  logic             cmpl_other_valid;

  // commands
  // The pointers and the list length have no meaning on the streams, so they
  // are cleared before the intake checks see them.
  always_comb begin
    cmd_in = pnf_desc_t'(s_cmd_tdata);
    cmd_in.data_ptr = '0;
    cmd_in.meta_ptr = '0;
    cmd_in.sg_count = '0;
    cmd_in.flags[FLAG_SG] = 1'b0;
  end

  // A descriptor that arrives while the head waits for the front end goes to
  // the skid register, so s_cmd_tready stays a flop output at one per clock.
  assign s_cmd_tready = cfg_init_done && !skid_valid_q;
  assign cmd_fire = s_cmd_tvalid && s_cmd_tready;
  assign cmd_leave = cmd_valid_q && fe_host_desc_ready;
  assign cmd_load = (!cmd_valid_q || cmd_leave) && (skid_valid_q || cmd_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
      cmd_q <= '0;
    end else begin
      if (cmd_load) begin
        cmd_q <= skid_valid_q ? skid_q : cmd_in;
      end
      if (cmd_load || cmd_leave) begin
        cmd_valid_q <= cmd_load;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
      skid_q <= '0;
    end else begin
      if (cmd_fire && cmd_valid_q && !cmd_leave) begin
        skid_q <= cmd_in;
      end
      if ((cmd_fire && cmd_valid_q && !cmd_leave) || cmd_leave) begin
        skid_valid_q <= cmd_fire && cmd_valid_q && !cmd_leave;
      end
    end
  end

  assign host_fe_desc_valid = cmd_valid_q;
  assign host_fe_desc = cmd_q;

  // program data
  pnf_stream_wdata #(
    .MAX_PAGES(MAX_PAGES)
  ) u_wdata (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_wdata_tvalid      (s_wdata_tvalid),
    .s_wdata_tready      (s_wdata_tready),
    .s_wdata_tdata       (s_wdata_tdata),
    .dmover_hmem_ar_valid(dmover_hmem_ar_valid),
    .hmem_dmover_ar_ready(hmem_dmover_ar_ready),
    .dmover_hmem_ar      (dmover_hmem_ar),
    .hmem_dmover_r_valid (hmem_dmover_r_valid),
    .dmover_hmem_r_ready (dmover_hmem_r_ready),
    .hmem_dmover_r       (hmem_dmover_r),
    .wdata_cmpl_req_valid(wdata_cmpl_req_valid),
    .cmpl_wdata_req_ready(cmpl_wdata_req_ready),
    .wdata_cmpl_req_tag  (wdata_cmpl_req_tag),
    .wdata_cmpl_req_cid  (wdata_cmpl_req_cid)
  );

  // read data
  pnf_stream_rdata u_rdata (
    .clk                 (clk),
    .rst_n               (rst_n),
    .dmover_hmem_aw_valid(dmover_hmem_aw_valid),
    .hmem_dmover_aw_ready(hmem_dmover_aw_ready),
    .dmover_hmem_aw      (dmover_hmem_aw),
    .dmover_hmem_w_valid (dmover_hmem_w_valid),
    .hmem_dmover_w_ready (hmem_dmover_w_ready),
    .dmover_hmem_w       (dmover_hmem_w),
    .hmem_dmover_b_valid (hmem_dmover_b_valid),
    .dmover_hmem_b_ready (dmover_hmem_b_ready),
    .hmem_dmover_b       (hmem_dmover_b),
    .m_rdata_tvalid      (m_rdata_tvalid),
    .m_rdata_tready      (m_rdata_tready),
    .m_rdata_tdata       (m_rdata_tdata),
    .m_rdata_tuser       (m_rdata_tuser),
    .m_rdata_tlast       (m_rdata_tlast)
  );

  // completion stream
  // The select moves only in a clock without a waiting entry, so an offered
  // entry stays on the port until it is taken.
  assign request_entry = '{
    cid: wdata_cmpl_req_cid,
    tag: wdata_cmpl_req_tag,
    status: ST_DATA_REQUEST,
    default: '0
  };

  assign m_cmpl_tvalid = (cmpl_sel_q == CMPL_SEL_REQUEST) ? wdata_cmpl_req_valid : fe_host_cqe_valid;
  assign m_cmpl_tdata = (cmpl_sel_q == CMPL_SEL_REQUEST) ? request_entry : fe_host_cqe;
  assign host_fe_cqe_ready = (cmpl_sel_q == CMPL_SEL_ENTRY) && m_cmpl_tready;
  assign cmpl_wdata_req_ready = (cmpl_sel_q == CMPL_SEL_REQUEST) && m_cmpl_tready;
  assign host_fe_free_valid = fe_host_cqe_valid && host_fe_cqe_ready;
  assign host_fe_free_tag = fe_host_cqe.tag;
  assign cmpl_other_valid = (cmpl_sel_q == CMPL_SEL_REQUEST) ? fe_host_cqe_valid : wdata_cmpl_req_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmpl_sel_q <= CMPL_SEL_ENTRY;
    end else if ((!m_cmpl_tvalid || m_cmpl_tready) && cmpl_other_valid) begin
      cmpl_sel_q <= (cmpl_sel_q == CMPL_SEL_REQUEST) ? CMPL_SEL_ENTRY : CMPL_SEL_REQUEST;
    end
  end

endmodule
