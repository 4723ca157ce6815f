module pnf_dmover
  import pnf_pkg::*;
  import pnf_dmover_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter bit HOST_STREAM = 1'b0
) (
  input  logic clk,
  input  logic rst_n,

  // scheduler
  input  logic            sched_dmover_assign_valid,
  output logic            dmover_sched_assign_ready,
  input  pnf_buf_assign_t sched_dmover_assign,
  output logic            dmover_sched_staged_valid,
  input  logic            sched_dmover_staged_ready,
  output pnf_buf_event_t  dmover_sched_staged,
  output logic            dmover_sched_release_valid,
  input  logic            sched_dmover_release_ready,
  output pnf_buf_event_t  dmover_sched_release,

  // sequencer events
  input  logic            [NUM_CH-1:0] seq_dmover_evt_valid,
  output logic            [NUM_CH-1:0] dmover_seq_evt_ready,
  input  pnf_seq_dm_evt_t [NUM_CH-1:0] seq_dmover_evt,

  // descriptor reads
  output logic             dmover_fe_desc_valid,
  input  logic             fe_dmover_desc_ready,
  output logic [TAG_W-1:0] dmover_fe_desc_tag,
  input  logic             fe_dmover_desc_rvalid,
  /* verilator lint_off UNUSEDSIGNAL */
  // only the pointers, the flags and the list length concern the data mover
  input  pnf_desc_t        fe_dmover_desc,
  /* verilator lint_on UNUSEDSIGNAL */

  // encoder pool
  output logic         dmover_enc_job_valid,
  input  logic         enc_dmover_job_ready,
  output pnf_ecc_job_t dmover_enc_job,
  input  logic         enc_dmover_done_valid,
  output logic         dmover_enc_done_ready,
  /* verilator lint_off UNUSEDSIGNAL */
  // a finished job is counted against its buffer, the slot is not needed
  input  pnf_ecc_job_t enc_dmover_done,
  /* verilator lint_on UNUSEDSIGNAL */

  // decoder pool
  output logic            dmover_dec_job_valid,
  input  logic            dec_dmover_job_ready,
  output pnf_ecc_job_t    dmover_dec_job,
  input  logic            dec_dmover_result_valid,
  output logic            dmover_dec_result_ready,
  input  pnf_dec_result_t dec_dmover_result,

  // ldpc decoder pool and its settings, both banks of every channel
  output logic                            dmover_ldpc_job_valid,
  input  logic                            ldpc_dmover_job_ready,
  output pnf_ldpc_job_t                   dmover_ldpc_job,
  input  logic                            ldpc_dmover_result_valid,
  output logic                            dmover_ldpc_result_ready,
  input  pnf_ldpc_result_t                ldpc_dmover_result,
  /* verilator lint_off UNUSEDSIGNAL */
  // soft decode jobs start in the soft store, so only the hard settings are used here
  input  pnf_ldpc_cfg_t    [NUM_CH-1:0][1:0] cfg_ch_ldpc,
  /* verilator lint_on UNUSEDSIGNAL */

  // read recovery
  output logic             dmover_rrm_page_valid,
  input  logic             rrm_dmover_page_ready,
  output pnf_page_result_t dmover_rrm_page,
  input  logic             rrm_dmover_final_valid,
  output logic             dmover_rrm_final_ready,
  input  pnf_read_final_t  rrm_dmover_final,

  // completion
  output logic      dmover_cmpl_valid,
  input  logic      cmpl_dmover_ready,
  output pnf_done_t dmover_cmpl_done,

  // page buffers, host side
  output logic          [NUM_CH-1:0]                dmover_pbuf_valid,
  input  logic          [NUM_CH-1:0]                pbuf_dmover_ready,
  output pnf_pbuf_req_t [NUM_CH-1:0]                dmover_pbuf_req,
  input  logic          [NUM_CH-1:0]                pbuf_dmover_rvalid,
  input  logic          [NUM_CH-1:0][WORD_BITS-1:0] pbuf_dmover_rdata,

  // host memory
  output logic            dmover_hmem_ar_valid,
  input  logic            hmem_dmover_ar_ready,
  output pnf_hmem_req_t   dmover_hmem_ar,
  input  logic            hmem_dmover_r_valid,
  output logic            dmover_hmem_r_ready,
  input  pnf_hmem_rdata_t hmem_dmover_r,
  output logic            dmover_hmem_aw_valid,
  input  logic            hmem_dmover_aw_ready,
  output pnf_hmem_req_t   dmover_hmem_aw,
  output logic            dmover_hmem_w_valid,
  input  logic            hmem_dmover_w_ready,
  output pnf_hmem_wdata_t dmover_hmem_w,
  input  logic            hmem_dmover_b_valid,
  output logic            dmover_hmem_b_ready,
  input  pnf_hmem_wresp_t hmem_dmover_b
);
  localparam int unsigned NUM_BUFS = NUM_CH * BUFS_PER_CH;
  localparam int unsigned NUM_IDS = 1 << HMEM_ID_W;
  localparam int unsigned RAM_DEPTH = NUM_BUFS * SG_BEATS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned DEC_FIFO_DEPTH = 16;
  localparam int unsigned ENC_FIFO_DEPTH = NUM_BUFS * SLOTS_PER_PAGE;
  localparam int unsigned CH_INDEX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam int unsigned BUF_INDEX_W = $clog2(NUM_BUFS);
  localparam logic [NERR_W-1:0] CORRECTED_MAX = '1;

  typedef enum logic [1:0] {
    DESC_IDLE,
    DESC_REQ,
    DESC_WAIT
  } desc_state_e;

  typedef struct packed {
    logic [BUF_W-1:0]  buf_index;
    logic [SLOT_W-1:0] slot;
  } slot_ref_t;

  // buffer contexts
  logic            [NUM_BUFS-1:0]                  buf_start;
  logic            [NUM_BUFS-1:0]                  buf_desc_load;
  logic            [NUM_BUFS-1:0]                  buf_landed;
  logic            [NUM_BUFS-1:0]                  buf_abort;
  logic            [NUM_BUFS-1:0]                  buf_final;
  logic            [NUM_BUFS-1:0]                  buf_evt_soft;
  logic            [NUM_BUFS-1:0]                  buf_dec_done;
  logic            [NUM_BUFS-1:0]                  buf_enc_done;
  logic            [NUM_BUFS-1:0]                  buf_rd_word;
  logic            [NUM_BUFS-1:0]                  buf_slot_complete;
  logic            [NUM_BUFS-1:0]                  buf_rd_burst_done;
  logic            [NUM_BUFS-1:0]                  buf_rd_error;
  logic            [NUM_BUFS-1:0]                  buf_list_beat;
  logic            [NUM_BUFS-1:0]                  buf_wr_burst_done;
  logic            [NUM_BUFS-1:0]                  buf_wr_error;
  logic            [NUM_BUFS-1:0]                  buf_ram_req_valid;
  logic            [NUM_BUFS-1:0]                  buf_ram_req_ready;
  logic            [NUM_BUFS-1:0][SG_ENTRY_W-1:0]  buf_ram_req_entry;
  logic            [NUM_BUFS-1:0]                  buf_ram_rvalid;
  logic            [NUM_BUFS-1:0]                  buf_rd_offer_valid;
  logic            [NUM_BUFS-1:0]                  buf_rd_offer_ready;
  pnf_dmover_rd_offer_t [NUM_BUFS-1:0]             buf_rd_offer;
  logic            [NUM_BUFS-1:0]                  buf_wr_offer_valid;
  logic            [NUM_BUFS-1:0]                  buf_wr_offer_ready;
  pnf_dmover_wr_offer_t [NUM_BUFS-1:0]             buf_wr_offer;
  logic            [NUM_BUFS-1:0]                  buf_page_valid;
  logic            [NUM_BUFS-1:0]                  buf_page_ready;
  pnf_page_result_t [NUM_BUFS-1:0]                 buf_page;
  logic            [NUM_BUFS-1:0]                  buf_done_valid;
  logic            [NUM_BUFS-1:0]                  buf_done_ready;
  pnf_done_t       [NUM_BUFS-1:0]                  buf_done;
  logic            [NUM_BUFS-1:0]                  buf_done_taken;
  logic            [BUF_INDEX_W-1:0]               done_index;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the done record needs to know its source buffer
  logic            [BUF_INDEX_W-1:0]               page_index;
  logic            [BUF_INDEX_W-1:0]               release_index;
  logic            [BUF_INDEX_W-1:0]               staged_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [NUM_BUFS-1:0]                  buf_release_valid;
  logic            [NUM_BUFS-1:0]                  buf_release_ready;
  pnf_buf_event_t  [NUM_BUFS-1:0]                  buf_release;
  logic            [NUM_BUFS-1:0]                  buf_staged_valid;
  logic            [NUM_BUFS-1:0]                  buf_staged_ready;
  pnf_buf_event_t  [NUM_BUFS-1:0]                  buf_staged;
  logic            [NUM_BUFS-1:0][TAG_W-1:0]       buf_tag;
  logic            [NUM_BUFS-1:0][T_LEVEL_W-1:0]   buf_t_level;
  logic            [NUM_BUFS-1:0]                  buf_bank;
  logic            [NUM_BUFS-1:0]                  buf_retry;
  logic            [NUM_BUFS-1:0]                  buf_accept_landed;
  logic            [NUM_BUFS-1:0]                  buf_accept_abort;
  logic            [NUM_BUFS-1:0]                  buf_accept_final;

  // ports stay closed until the clock after reset
  logic open_q;

  // descriptor fetch
  desc_state_e      desc_state_q;
  logic [BUF_W-1:0] desc_buf_q;
  logic [TAG_W-1:0] desc_tag_q;
  logic [BUF_W-1:0] assign_buf;
  logic [HADDR_W-1:0] desc_data_ptr;
  logic [HADDR_W-1:0] desc_meta_ptr;
  logic               desc_sg;

  // sequencer events
  logic [NUM_CH-1:0]     evt_enable;
  logic                  evt_grant;
  logic [CH_INDEX_W-1:0] evt_grant_ch;
  logic                  evt_stage_q;
  pnf_seq_dm_evt_t       evt_q;
  logic [CH_W-1:0]       evt_ch_q;
  logic [BUF_W-1:0]      evt_buf;
  logic                  evt_match;
  logic                  evt_to_decoder;
  logic                  evt_leave;
  logic                  evt_ldpc;
  logic                  evt_soft;
  /* verilator lint_off UNUSEDSIGNAL */
  pnf_ldpc_cfg_t         evt_ldpc_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  // decoder and encoder jobs
  logic      dec_push_ready;
  logic      bch_push_ready;
  logic      bch_pop_valid;
  slot_ref_t bch_head;
  logic      ldpc_push_ready;
  pnf_ldpc_job_t ldpc_push;

  // decoder results, one pool per clock
  logic             res_prefer_ldpc_q;
  logic             res_take_ldpc;
  logic             res_valid;
  logic [CH_W-1:0]  res_ch;
  logic             res_buf_id;
  logic [SLOT_W-1:0] res_slot;
  logic             res_fail;
  logic [NERR_W-1:0] res_corrected;
  logic [LDPC_ITER_W-1:0] res_iterations;
  logic             res_soft;
  logic      enc_push_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // the encoder fifo has room for every slot of every buffer, so it never
  // fills, which the bound checker asserts
  logic      enc_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_ref_t enc_push;
  logic      enc_pop_valid;
  slot_ref_t enc_head;

  // host reads
  logic                 rd_grant;
  logic [BUF_INDEX_W-1:0] rd_grant_buf;
  logic                 rd_enable;
  logic [NUM_BUFS-1:0]  rd_room;
  logic                 rd_r_ready;
  logic [NUM_IDS-1:0]   rd_id_busy;
  logic                 rd_id_free;
  logic [HMEM_ID_W-1:0] rd_id;
  pnf_dmover_rd_offer_t rd_sel;
  pnf_dmover_rd_tag_t   rd_tag;
  logic                 ar_valid_q;
  pnf_hmem_req_t        ar_q;
  logic [NUM_CH-1:0]    rd_pbuf_valid;
  logic [NUM_CH-1:0]    rd_pbuf_ready;
  pnf_pbuf_req_t        rd_pbuf_req;
  logic                 ram_we;
  logic [RAM_ADDR_W-1:0] ram_waddr;
  logic [WORD_BITS-1:0] ram_wdata;
  logic                 rd_evt_valid;
  logic [BUF_W-1:0]     rd_evt_buf;
  logic                 rd_evt_word;
  logic [SLOT_W-1:0]    rd_evt_slot;
  logic                 rd_evt_burst_done;
  logic                 rd_evt_error;
  logic                 rd_evt_list;
  pnf_dmover_list_beat_t rd_evt_list_info;

  // host writes
  logic                 wr_grant;
  logic [BUF_INDEX_W-1:0] wr_grant_buf;
  logic [NUM_BUFS-1:0]  wr_enable;
  logic [NUM_IDS-1:0]   wr_id_busy_q;
  logic [NUM_IDS-1:0][BUF_W-1:0] wr_id_buf_q;
  logic                 wr_id_free;
  logic [HMEM_ID_W-1:0] wr_id;
  pnf_dmover_wr_offer_t wr_sel;
  logic                 aw_valid_q;
  pnf_hmem_req_t        aw_q;
  logic [NUM_CH-1:0]    fetch_ready;
  pnf_dmover_fetch_t    fetch;
  logic [NUM_CH-1:0]    wr_pbuf_valid;
  logic [NUM_CH-1:0]    wr_pbuf_ready;
  pnf_pbuf_req_t [NUM_CH-1:0] wr_pbuf_req;
  logic [BUF_W-1:0]     b_buf;

  // page buffer ports
  logic [NUM_CH-1:0]    port_lock_q;
  logic [NUM_CH-1:0]    port_lock_wr_q;
  logic [NUM_CH-1:0]    port_prefer_wr_q;
  logic [NUM_CH-1:0]    port_sel_wr;

  // scatter-gather ram
  logic                  ram_grant;
  logic [BUF_INDEX_W-1:0] ram_grant_buf;
  logic                  ram_en;
  logic [RAM_ADDR_W-1:0] ram_addr;
  logic [WORD_BITS-1:0]  ram_rdata;
  logic                  ram_rvalid_q;
  logic [BUF_W-1:0]      ram_rbuf_q;
  logic                  ram_rhalf_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // the reserved dword and the low bits were checked when the list arrived
  logic [127:0]          ram_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HADDR_W-1:0]    ram_entry_addr;
  logic [POS_W-1:0]      ram_entry_words;

  // contexts
  for (genvar b = 0; b < NUM_BUFS; b++) begin : g_buf
    pnf_dmover_buf #(
      .BUF_INDEX(b)
    ) u_buf (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (buf_start[b]),
      .start_assign  (sched_dmover_assign),
      .desc_load     (buf_desc_load[b]),
      .desc_data_ptr (desc_data_ptr),
      .desc_meta_ptr (desc_meta_ptr),
      .desc_sg       (desc_sg),
      .desc_sg_count (fe_dmover_desc.sg_count),
      .landed        (buf_landed[b]),
      .abort         (buf_abort[b]),
      .abort_status  (evt_q.status),
      .evt_soft      (buf_evt_soft[b]),
      .final_load    (buf_final[b]),
      .final_fail_map(rrm_dmover_final.fail_map),
      .final_retry_steps(rrm_dmover_final.retry_steps),
      .final_soft_done(rrm_dmover_final.soft_done),
      .dec_done      (buf_dec_done[b]),
      .dec_soft      (res_soft),
      .dec_slot      (res_slot),
      .dec_fail      (res_fail),
      .dec_corrected (res_corrected),
      .dec_iterations(res_iterations),
      .enc_done      (buf_enc_done[b]),
      .rd_word       (buf_rd_word[b]),
      .rd_word_slot  (rd_evt_slot),
      .slot_complete (buf_slot_complete[b]),
      .rd_burst_done (buf_rd_burst_done[b]),
      .rd_error      (buf_rd_error[b]),
      .list_beat     (buf_list_beat[b]),
      .list_info     (rd_evt_list_info),
      .wr_burst_done (buf_wr_burst_done[b]),
      .wr_error      (buf_wr_error[b]),
      .ram_req_valid (buf_ram_req_valid[b]),
      .ram_req_ready (buf_ram_req_ready[b]),
      .ram_req_entry (buf_ram_req_entry[b]),
      .ram_rvalid    (buf_ram_rvalid[b]),
      .ram_entry_addr(ram_entry_addr),
      .ram_entry_words(ram_entry_words),
      .rd_offer_valid(buf_rd_offer_valid[b]),
      .rd_offer_ready(buf_rd_offer_ready[b]),
      .rd_offer      (buf_rd_offer[b]),
      .wr_offer_valid(buf_wr_offer_valid[b]),
      .wr_offer_ready(buf_wr_offer_ready[b]),
      .wr_offer      (buf_wr_offer[b]),
      .page_valid    (buf_page_valid[b]),
      .page_ready    (buf_page_ready[b]),
      .page          (buf_page[b]),
      .done_valid    (buf_done_valid[b]),
      .done_ready    (buf_done_ready[b]),
      .done          (buf_done[b]),
      .done_taken    (buf_done_taken[b]),
      .release_valid (buf_release_valid[b]),
      .release_ready (buf_release_ready[b]),
      .release_evt   (buf_release[b]),
      .staged_valid  (buf_staged_valid[b]),
      .staged_ready  (buf_staged_ready[b]),
      .staged_evt    (buf_staged[b]),
      .buf_tag       (buf_tag[b]),
      .buf_t_level   (buf_t_level[b]),
      .buf_bank      (buf_bank[b]),
      .buf_retry     (buf_retry[b]),
      .accept_landed (buf_accept_landed[b]),
      .accept_abort  (buf_accept_abort[b]),
      .accept_final  (buf_accept_final[b])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // assignment and descriptor fetch
  assign assign_buf = {sched_dmover_assign.ch, sched_dmover_assign.buf_id};
  assign dmover_sched_assign_ready = open_q && (desc_state_q == DESC_IDLE);
  assign dmover_fe_desc_valid = (desc_state_q == DESC_REQ);
  assign dmover_fe_desc_tag = desc_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_state_q <= DESC_IDLE;
      desc_buf_q <= '0;
      desc_tag_q <= '0;
    end else begin
      case (desc_state_q)
        DESC_IDLE: begin
          if (sched_dmover_assign_valid && dmover_sched_assign_ready) begin
            desc_state_q <= DESC_REQ;
            desc_buf_q <= assign_buf;
            desc_tag_q <= sched_dmover_assign.tag;
          end
        end
        DESC_REQ: begin
          if (fe_dmover_desc_ready) begin
            desc_state_q <= DESC_WAIT;
          end
        end
        DESC_WAIT: begin
          if (fe_dmover_desc_rvalid) begin
            desc_state_q <= DESC_IDLE;
          end
        end
        default: desc_state_q <= DESC_IDLE;
      endcase
    end
  end

  // host addresses
  if (HOST_STREAM) begin : g_stream_addr
    assign desc_data_ptr = stream_addr(desc_tag_q, fe_dmover_desc.cid, 1'b0);
    assign desc_meta_ptr = stream_addr(desc_tag_q, fe_dmover_desc.cid, 1'b1);
    assign desc_sg = 1'b0;
  end else begin : g_ring_addr
    assign desc_data_ptr = fe_dmover_desc.data_ptr;
    assign desc_meta_ptr = fe_dmover_desc.meta_ptr;
    assign desc_sg = fe_dmover_desc.flags[FLAG_SG];
  end

  always_comb begin
    buf_start = '0;
    buf_desc_load = '0;
    if (sched_dmover_assign_valid && dmover_sched_assign_ready) begin
      buf_start[assign_buf] = 1'b1;
    end
    if ((desc_state_q == DESC_WAIT) && fe_dmover_desc_rvalid) begin
      buf_desc_load[desc_buf_q] = 1'b1;
    end
  end

  // sequencer events
  assign evt_buf = {evt_ch_q, evt_q.buf_id};
  assign evt_match = (buf_tag[evt_buf] == evt_q.tag);
  assign evt_to_decoder = (evt_q.kind == DM_SLOT_LANDED) && evt_match && buf_accept_landed[evt_buf];
  assign evt_leave = evt_stage_q && (!evt_to_decoder || dec_push_ready);
  assign evt_enable = {NUM_CH{open_q && (!evt_stage_q || evt_leave)}};

  pnf_dmover_arb #(
    .N(NUM_CH)
  ) u_evt_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_valid  (seq_dmover_evt_valid),
    .req_enable (evt_enable),
    .req_ready  (dmover_seq_evt_ready),
    .grant_valid(evt_grant),
    .grant_index(evt_grant_ch)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_stage_q <= 1'b0;
      evt_q <= '0;
      evt_ch_q <= '0;
    end else if (!evt_stage_q || evt_leave) begin
      evt_stage_q <= evt_grant;
      if (evt_grant) begin
        evt_q <= seq_dmover_evt[evt_grant_ch];
        evt_ch_q <= CH_W'(evt_grant_ch);
      end
    end
  end

  always_comb begin
    buf_landed = '0;
    buf_abort = '0;
    buf_evt_soft = '0;
    if (evt_leave && evt_to_decoder) begin
      buf_landed[evt_buf] = 1'b1;
      buf_evt_soft[evt_buf] = evt_q.soft_step;
    end
    if (evt_stage_q && (evt_q.kind == DM_DOUT_ABORT) && evt_match && buf_accept_abort[evt_buf]) begin
      buf_abort[evt_buf] = 1'b1;
      buf_evt_soft[evt_buf] = evt_q.soft_step;
    end
  end

  // decoder jobs, oldest first within each pool
  // A slot goes to the pool of its command's code. An LDPC job takes the hard settings of the
  // bank of the command's epoch and is a retry job once the first page result has left. A slot
  // of a soft step is a combine job for the soft store, which carries no settings.
  assign evt_soft = evt_q.soft_step;
  assign evt_ldpc = (buf_t_level[evt_buf] == ECC_LDPC) || evt_soft;
  assign evt_ldpc_cfg = cfg_ch_ldpc[evt_ch_q[CH_INDEX_W-1:0]][buf_bank[evt_buf]];
  assign dec_push_ready = evt_ldpc ? ldpc_push_ready : bch_push_ready;

  always_comb begin
    ldpc_push = '{
      ch: evt_ch_q,
      buf_id: evt_q.buf_id,
      slot: evt_q.slot,
      kind: buf_retry[evt_buf] ? LDPC_RETRY : LDPC_FIRST,
      hard_mag: evt_ldpc_cfg.hard_mag,
      iter_limit: evt_ldpc_cfg.hard_iter_limit,
      strobe0: 1'b0,
      soft_mag: '0
    };
    if (evt_soft) begin
      ldpc_push = '{
        ch: evt_ch_q,
        buf_id: evt_q.buf_id,
        slot: evt_q.slot,
        kind: LDPC_COMBINE,
        hard_mag: '0,
        iter_limit: '0,
        strobe0: evt_q.strobe0,
        soft_mag: '0
      };
    end
  end

  pnf_dmover_fifo #(
    .WIDTH($bits(slot_ref_t)),
    .DEPTH(DEC_FIFO_DEPTH)
  ) u_dec_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(evt_stage_q && evt_to_decoder && !evt_ldpc),
    .push_ready(bch_push_ready),
    .push_data (slot_ref_t'{buf_index: evt_buf, slot: evt_q.slot}),
    .pop_valid (bch_pop_valid),
    .pop_ready (dec_dmover_job_ready),
    .pop_data  (bch_head)
  );

  assign dmover_dec_job_valid = bch_pop_valid;
  assign dmover_dec_job = '{
    ch: bch_head.buf_index[BUF_W-1:1],
    buf_id: bch_head.buf_index[0],
    slot: bch_head.slot,
    t_level: buf_t_level[bch_head.buf_index]
  };

  pnf_dmover_fifo #(
    .WIDTH($bits(pnf_ldpc_job_t)),
    .DEPTH(DEC_FIFO_DEPTH)
  ) u_ldpc_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(evt_stage_q && evt_to_decoder && evt_ldpc),
    .push_ready(ldpc_push_ready),
    .push_data (ldpc_push),
    .pop_valid (dmover_ldpc_job_valid),
    .pop_ready (ldpc_dmover_job_ready),
    .pop_data  (dmover_ldpc_job)
  );

  // results, the pools take turns when both have one
  // Each ready looks at the other pool's valid only, so neither depends on its own valid.
  assign dmover_dec_result_ready = open_q && !(ldpc_dmover_result_valid && res_prefer_ldpc_q);
  assign dmover_ldpc_result_ready = open_q && !(dec_dmover_result_valid && !res_prefer_ldpc_q);
  assign res_take_ldpc = ldpc_dmover_result_valid && dmover_ldpc_result_ready;
  assign res_valid = (dec_dmover_result_valid && dmover_dec_result_ready) || res_take_ldpc;

  always_comb begin
    if (res_take_ldpc) begin
      res_ch = ldpc_dmover_result.ch;
      res_buf_id = ldpc_dmover_result.buf_id;
      res_slot = ldpc_dmover_result.slot;
      res_fail = ldpc_dmover_result.fail;
      res_corrected = (ldpc_dmover_result.corrected > LDPC_CORR_W'(CORRECTED_MAX)) ? CORRECTED_MAX
                      : NERR_W'(ldpc_dmover_result.corrected);
      res_iterations = ldpc_dmover_result.iterations;
      res_soft = (ldpc_dmover_result.kind == LDPC_SOFT);
    end else begin
      res_ch = dec_dmover_result.ch;
      res_buf_id = dec_dmover_result.buf_id;
      res_slot = dec_dmover_result.slot;
      res_fail = dec_dmover_result.fail;
      res_corrected = dec_dmover_result.corrected;
      res_iterations = '0;
      res_soft = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_prefer_ldpc_q <= 1'b0;
    end else if (res_valid) begin
      res_prefer_ldpc_q <= !res_take_ldpc;
    end
  end

  always_comb begin
    buf_dec_done = '0;
    if (res_valid) begin
      buf_dec_done[{res_ch, res_buf_id}] = 1'b1;
    end
  end

  // encoder jobs in the order slots fill
  always_comb begin
    enc_push_valid = |buf_slot_complete;
    enc_push = '{buf_index: rd_evt_buf, slot: rd_evt_slot};
  end

  pnf_dmover_fifo #(
    .WIDTH($bits(slot_ref_t)),
    .DEPTH(ENC_FIFO_DEPTH)
  ) u_enc_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(enc_push_valid),
    .push_ready(enc_push_ready),
    .push_data (enc_push),
    .pop_valid (enc_pop_valid),
    .pop_ready (enc_dmover_job_ready),
    .pop_data  (enc_head)
  );

  assign dmover_enc_job_valid = enc_pop_valid;
  assign dmover_enc_job = '{
    ch: enc_head.buf_index[BUF_W-1:1],
    buf_id: enc_head.buf_index[0],
    slot: enc_head.slot,
    t_level: buf_t_level[enc_head.buf_index]
  };
  assign dmover_enc_done_ready = open_q;

  always_comb begin
    buf_enc_done = '0;
    if (enc_dmover_done_valid && dmover_enc_done_ready) begin
      buf_enc_done[{enc_dmover_done.ch, enc_dmover_done.buf_id}] = 1'b1;
    end
  end

  // read recovery finals
  assign dmover_rrm_final_ready = open_q;

  always_comb begin
    buf_final = '0;
    if (rrm_dmover_final_valid && dmover_rrm_final_ready
        && (buf_tag[{rrm_dmover_final.ch, rrm_dmover_final.buf_id}] == rrm_dmover_final.tag)
        && buf_accept_final[{rrm_dmover_final.ch, rrm_dmover_final.buf_id}]) begin
      buf_final[{rrm_dmover_final.ch, rrm_dmover_final.buf_id}] = 1'b1;
    end
  end

  // host read bursts
  always_comb begin
    rd_id_free = 1'b0;
    rd_id = '0;
    for (int i = NUM_IDS - 1; i >= 0; i--) begin
      if (!rd_id_busy[i]) begin
        rd_id_free = 1'b1;
        rd_id = HMEM_ID_W'(i);
      end
    end
  end

  assign rd_enable = (!ar_valid_q || hmem_dmover_ar_ready) && rd_id_free;

  pnf_dmover_arb #(
    .N(NUM_BUFS)
  ) u_rd_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_valid  (buf_rd_offer_valid),
    .req_enable ({NUM_BUFS{rd_enable}} & rd_room),
    .req_ready  (buf_rd_offer_ready),
    .grant_valid(rd_grant),
    .grant_index(rd_grant_buf)
  );

  // open reads per buffer
  if (HOST_STREAM) begin : g_rd_limit
    localparam int unsigned OPEN_W = $clog2(STREAM_RD_LIMIT + 1);
    logic [NUM_BUFS-1:0][OPEN_W-1:0] rd_open_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_open_q <= '0;
      end else begin
        for (int b = 0; b < NUM_BUFS; b++) begin
          rd_open_q[b] <= rd_open_q[b]
                          + OPEN_W'(rd_grant && (rd_grant_buf == BUF_INDEX_W'(b)))
                          - OPEN_W'(rd_evt_valid && rd_evt_burst_done && (rd_evt_buf == BUF_W'(b)));
        end
      end
    end

    for (genvar b = 0; b < NUM_BUFS; b++) begin : g_room
      assign rd_room[b] = (rd_open_q[b] < OPEN_W'(STREAM_RD_LIMIT));
    end
  end else begin : g_rd_no_limit
    assign rd_room = '1;
  end

  assign rd_sel = buf_rd_offer[rd_grant_buf];
  assign rd_tag = '{buf_index: BUF_W'(rd_grant_buf), kind: rd_sel.kind, pos: rd_sel.pos};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_q <= '0;
    end else if (!ar_valid_q || hmem_dmover_ar_ready) begin
      ar_valid_q <= rd_grant;
      if (rd_grant) begin
        ar_q <= '{addr: rd_sel.addr, len: rd_sel.len, id: rd_id};
      end
    end
  end

  assign dmover_hmem_ar_valid = ar_valid_q;
  assign dmover_hmem_ar = ar_q;

  pnf_dmover_rd #(
    .NUM_CH  (NUM_CH),
    .NUM_BUFS(NUM_BUFS)
  ) u_rd (
    .clk           (clk),
    .rst_n         (rst_n),
    .alloc_valid   (rd_grant),
    .alloc_id      (rd_id),
    .alloc_tag     (rd_tag),
    .id_busy       (rd_id_busy),
    .hmem_r_valid  (hmem_dmover_r_valid && open_q),
    .hmem_r_ready  (rd_r_ready),
    .hmem_r        (hmem_dmover_r),
    .pbuf_valid    (rd_pbuf_valid),
    .pbuf_ready    (rd_pbuf_ready),
    .pbuf_req      (rd_pbuf_req),
    .ram_we        (ram_we),
    .ram_waddr     (ram_waddr),
    .ram_wdata     (ram_wdata),
    .evt_valid     (rd_evt_valid),
    .evt_buf       (rd_evt_buf),
    .evt_word      (rd_evt_word),
    .evt_slot      (rd_evt_slot),
    .evt_burst_done(rd_evt_burst_done),
    .evt_error     (rd_evt_error),
    .evt_list      (rd_evt_list),
    .evt_list_info (rd_evt_list_info)
  );

  assign dmover_hmem_r_ready = open_q && rd_r_ready;

  always_comb begin
    buf_rd_word = '0;
    buf_rd_burst_done = '0;
    buf_rd_error = '0;
    buf_list_beat = '0;
    if (rd_evt_valid) begin
      buf_rd_word[rd_evt_buf] = rd_evt_word;
      buf_rd_burst_done[rd_evt_buf] = rd_evt_burst_done;
      buf_rd_error[rd_evt_buf] = rd_evt_error;
      buf_list_beat[rd_evt_buf] = rd_evt_list;
    end
  end

  // host write bursts
  always_comb begin
    wr_id_free = 1'b0;
    wr_id = '0;
    for (int i = NUM_IDS - 1; i >= 0; i--) begin
      if (!wr_id_busy_q[i]) begin
        wr_id_free = 1'b1;
        wr_id = HMEM_ID_W'(i);
      end
    end
  end

  // A channel takes a new burst only when its read stream has room, so the
  // write order interleaves channels whenever several have data ready.
  always_comb begin
    for (int b = 0; b < NUM_BUFS; b++) begin
      wr_enable[b] = (!aw_valid_q || hmem_dmover_aw_ready) && wr_id_free && fetch_ready[b / BUFS_PER_CH];
    end
  end

  // The oldest command writes first, which keeps the tail of each read short
  // when the write channel is busy.
  pnf_dmover_age #(
    .N(NUM_BUFS)
  ) u_wr_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .touch_valid(sched_dmover_assign_valid && dmover_sched_assign_ready),
    .touch_index(BUF_INDEX_W'(assign_buf)),
    .req_valid  (buf_wr_offer_valid),
    .req_enable (wr_enable),
    .req_ready  (buf_wr_offer_ready),
    .grant_valid(wr_grant),
    .grant_index(wr_grant_buf)
  );

  assign wr_sel = buf_wr_offer[wr_grant_buf];
  assign fetch = '{
    buf_index: BUF_W'(wr_grant_buf),
    meta: wr_sel.meta,
    start: pbuf_word(wr_sel.pos[POS_W-2 -: SLOT_W], BUF_ADDR_W'(wr_sel.pos[4:0])),
    len: wr_sel.len
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_q <= '0;
    end else if (!aw_valid_q || hmem_dmover_aw_ready) begin
      aw_valid_q <= wr_grant;
      if (wr_grant) begin
        aw_q <= '{addr: wr_sel.addr, len: wr_sel.len, id: wr_id};
      end
    end
  end

  assign dmover_hmem_aw_valid = aw_valid_q;
  assign dmover_hmem_aw = aw_q;

  pnf_dmover_wr #(
    .NUM_CH(NUM_CH)
  ) u_wr (
    .clk         (clk),
    .rst_n       (rst_n),
    .fetch_valid (wr_grant),
    .fetch_ready (fetch_ready),
    .fetch       (fetch),
    .pbuf_valid  (wr_pbuf_valid),
    .pbuf_ready  (wr_pbuf_ready),
    .pbuf_req    (wr_pbuf_req),
    .pbuf_rvalid (pbuf_dmover_rvalid),
    .pbuf_rdata  (pbuf_dmover_rdata),
    .hmem_w_valid(dmover_hmem_w_valid),
    .hmem_w_ready(hmem_dmover_w_ready),
    .hmem_w      (dmover_hmem_w)
  );

  // write responses
  assign dmover_hmem_b_ready = open_q;
  assign b_buf = wr_id_buf_q[hmem_dmover_b.id];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_id_busy_q <= '0;
      wr_id_buf_q <= '0;
    end else begin
      if (hmem_dmover_b_valid && dmover_hmem_b_ready) begin
        wr_id_busy_q[hmem_dmover_b.id] <= 1'b0;
      end
      if (wr_grant) begin
        wr_id_busy_q[wr_id] <= 1'b1;
        wr_id_buf_q[wr_id] <= BUF_W'(wr_grant_buf);
      end
    end
  end

  always_comb begin
    buf_wr_burst_done = '0;
    buf_wr_error = '0;
    if (hmem_dmover_b_valid && dmover_hmem_b_ready) begin
      buf_wr_burst_done[b_buf] = 1'b1;
      buf_wr_error[b_buf] = hmem_dmover_b.resp[1];
    end
  end

  // page buffer port per channel
  // A request that was offered and not taken keeps the port, so its payload
  // holds until the page buffer accepts it.
  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (port_lock_q[ch]) begin
        port_sel_wr[ch] = port_lock_wr_q[ch];
      end else if (port_prefer_wr_q[ch]) begin
        port_sel_wr[ch] = wr_pbuf_valid[ch];
      end else begin
        port_sel_wr[ch] = !rd_pbuf_valid[ch];
      end
      dmover_pbuf_valid[ch] = port_sel_wr[ch] ? wr_pbuf_valid[ch] : rd_pbuf_valid[ch];
      dmover_pbuf_req[ch] = port_sel_wr[ch] ? wr_pbuf_req[ch] : rd_pbuf_req;
      wr_pbuf_ready[ch] = port_sel_wr[ch] && pbuf_dmover_ready[ch];
      rd_pbuf_ready[ch] = !port_sel_wr[ch] && pbuf_dmover_ready[ch];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_lock_q <= '0;
      port_lock_wr_q <= '0;
      port_prefer_wr_q <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        port_lock_q[ch] <= dmover_pbuf_valid[ch] && !pbuf_dmover_ready[ch];
        port_lock_wr_q[ch] <= port_sel_wr[ch];
        if (dmover_pbuf_valid[ch] && pbuf_dmover_ready[ch]) begin
          port_prefer_wr_q[ch] <= !port_sel_wr[ch];
        end
      end
    end
  end

  // scatter-gather entries
  // List beats are written as they arrive, and entry reads wait for a clock
  // with no write.
  pnf_dmover_arb #(
    .N(NUM_BUFS)
  ) u_ram_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_valid  (buf_ram_req_valid),
    .req_enable ({NUM_BUFS{!ram_we}}),
    .req_ready  (buf_ram_req_ready),
    .grant_valid(ram_grant),
    .grant_index(ram_grant_buf)
  );

  assign ram_en = ram_we || ram_grant;
  assign ram_addr = ram_we ? ram_waddr
                  : RAM_ADDR_W'({BUF_W'(ram_grant_buf), buf_ram_req_entry[ram_grant_buf][SG_ENTRY_W-1:1]});

  pnf_ram_1p #(
    .DEPTH(RAM_DEPTH),
    .WIDTH(WORD_BITS)
  ) u_sg_ram (
    .clk      (clk),
    .ram_en   (ram_en),
    .ram_we   (ram_we),
    .ram_addr (ram_addr),
    .ram_wdata(ram_wdata),
    .ram_rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_rvalid_q <= 1'b0;
      ram_rbuf_q <= '0;
      ram_rhalf_q <= 1'b0;
    end else begin
      ram_rvalid_q <= ram_grant;
      if (ram_grant) begin
        ram_rbuf_q <= BUF_W'(ram_grant_buf);
        ram_rhalf_q <= buf_ram_req_entry[ram_grant_buf][0];
      end
    end
  end

  assign ram_entry = ram_rhalf_q ? ram_rdata[255:128] : ram_rdata[127:0];
  assign ram_entry_addr = {ram_entry[HADDR_W-1:5], 5'd0};
  assign ram_entry_words = ram_entry[64+5 +: POS_W];

  always_comb begin
    buf_ram_rvalid = '0;
    if (ram_rvalid_q) begin
      buf_ram_rvalid[ram_rbuf_q] = 1'b1;
    end
  end

  // results to the recovery manager, completion unit and scheduler
  pnf_dmover_merge #(
    .N    (NUM_BUFS),
    .WIDTH($bits(pnf_page_result_t))
  ) u_page_merge (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (buf_page_valid),
    .in_ready (buf_page_ready),
    .in_data  (buf_page),
    .out_valid(dmover_rrm_page_valid),
    .out_ready(rrm_dmover_page_ready),
    .out_data (dmover_rrm_page),
    .out_index(page_index)
  );

  pnf_dmover_merge #(
    .N    (NUM_BUFS),
    .WIDTH($bits(pnf_done_t))
  ) u_done_merge (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (buf_done_valid),
    .in_ready (buf_done_ready),
    .in_data  (buf_done),
    .out_valid(dmover_cmpl_valid),
    .out_ready(cmpl_dmover_ready),
    .out_data (dmover_cmpl_done),
    .out_index(done_index)
  );

  // a buffer is released only after the completion unit has its record
  always_comb begin
    buf_done_taken = '0;
    if (dmover_cmpl_valid && cmpl_dmover_ready) begin
      buf_done_taken[done_index] = 1'b1;
    end
  end

  pnf_dmover_merge #(
    .N    (NUM_BUFS),
    .WIDTH($bits(pnf_buf_event_t))
  ) u_release_merge (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (buf_release_valid),
    .in_ready (buf_release_ready),
    .in_data  (buf_release),
    .out_valid(dmover_sched_release_valid),
    .out_ready(sched_dmover_release_ready),
    .out_data (dmover_sched_release),
    .out_index(release_index)
  );

  pnf_dmover_merge #(
    .N    (NUM_BUFS),
    .WIDTH($bits(pnf_buf_event_t))
  ) u_staged_merge (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (buf_staged_valid),
    .in_ready (buf_staged_ready),
    .in_data  (buf_staged),
    .out_valid(dmover_sched_staged_valid),
    .out_ready(sched_dmover_staged_ready),
    .out_data (dmover_sched_staged),
    .out_index(staged_index)
  );

endmodule
