module pnf_seq_dp
  import pnf_pkg::*;
  import pnf_seq_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  // executor
  input  logic                      exec_dp_start,
  input  logic                      exec_dp_din,
  input  logic                      exec_dp_restore,
  input  pnf_seq_pos_t              exec_dp_pos,
  input  logic [SLOTS_PER_PAGE-1:0] exec_dp_mask,
  input  logic [31:0]               exec_dp_scram,
  input  logic [TAG_W-1:0]          exec_dp_tag,
  input  logic                      exec_dp_buf_id,
  input  logic                      exec_dp_soft_step,
  input  logic                      exec_dp_strobe0,
  input  logic [ROW_W-1:0]          exec_dp_row,
  input  logic                      exec_dp_scramble,
  input  logic                      exec_dp_stop,
  input  logic                      exec_dp_beat_take,
  output logic                      dp_exec_beat_valid,
  output logic [DQ_W-1:0]           dp_exec_beat,
  input  logic                      exec_dp_rdata_valid,
  input  logic [DQ_W-1:0]           phy_seq_rdata,
  output logic                      dp_exec_idle,
  output logic                      dp_exec_dm_space,
  output logic [31:0]               dp_exec_scram,

  // read aborts from the event unit
  input  logic            evt_dm_valid,
  output logic            dm_evt_ready,
  input  pnf_seq_dm_evt_t evt_dm,

  // page buffer, nand side
  output logic                 seq_pbuf_valid,
  input  logic                 pbuf_seq_ready,
  output pnf_pbuf_req_t        seq_pbuf_req,
  input  logic                 pbuf_seq_rvalid,
  input  logic [WORD_BITS-1:0] pbuf_seq_rdata,

  // data mover
  output logic            seq_dmover_evt_valid,
  input  logic            dmover_seq_evt_ready,
  output pnf_seq_dm_evt_t seq_dmover_evt
);

  localparam int unsigned DM_CNT_W = $clog2(DM_FIFO_DEPTH + 1);
  localparam int unsigned DM_PTR_W = $clog2(DM_FIFO_DEPTH);
  localparam int unsigned DIN_CNT_W = $clog2(DIN_FIFO_DEPTH + 1);
  localparam int unsigned DIN_PTR_W = $clog2(DIN_FIFO_DEPTH);

  // transfer setup
  logic                      din_q;
  logic                      din_active_q;
  logic [SLOTS_PER_PAGE-1:0] mask_q;
  logic [TAG_W-1:0]          tag_q;
  logic                      buf_id_q;
  logic                      soft_step_q;
  logic                      strobe0_q;
  logic [ROW_W-1:0]          row_q;
  logic                      scramble_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      din_q <= 1'b0;
      mask_q <= '0;
      tag_q <= '0;
      buf_id_q <= 1'b0;
      soft_step_q <= 1'b0;
      strobe0_q <= 1'b0;
      row_q <= '0;
      scramble_q <= 1'b0;
    end else if (exec_dp_start) begin
      din_q <= exec_dp_din;
      mask_q <= exec_dp_mask;
      tag_q <= exec_dp_tag;
      buf_id_q <= exec_dp_buf_id;
      soft_step_q <= exec_dp_soft_step;
      strobe0_q <= exec_dp_strobe0;
      row_q <= exec_dp_row;
      scramble_q <= exec_dp_scramble;
    end
  end

  // beat cursor
  pnf_seq_pos_t          cur_pos_q;
  logic [BEAT_IDX_W-1:0] cur_beat_q;
  logic                  beat_event;
  logic                  word_done;
  logic                  slot_done;
  pnf_slot_pick_t        next_pick;

  assign beat_event = din_q ? exec_dp_beat_take : exec_dp_rdata_valid;
  assign word_done = (cur_beat_q == BEAT_IDX_W'(BEATS_PER_WORD - 1));
  assign slot_done = word_done && (cur_pos_q.word == WORD_IDX_W'(WORDS_PER_SLOT - 1));
  assign next_pick = next_slot_after(mask_q, cur_pos_q.slot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_pos_q <= '0;
      cur_beat_q <= '0;
    end else begin
      if (beat_event) begin
        cur_beat_q <= cur_beat_q + 1'b1;
      end
      if (beat_event && word_done) begin
        cur_pos_q.word <= cur_pos_q.word + 1'b1;
      end
      if (beat_event && slot_done) begin
        cur_pos_q <= '{slot: next_pick.slot, word: '0};
      end
      if (exec_dp_start) begin
        cur_pos_q <= exec_dp_pos;
        cur_beat_q <= '0;
      end
    end
  end

  // keystream
  logic [31:0]       keystream;
  logic [31:0]       lane_mask;
  logic [SLOT_W-1:0] scram_slot;

  assign scram_slot = exec_dp_start ? exec_dp_pos.slot : (next_pick.found ? next_pick.slot : cur_pos_q.slot);

  pnf_scram u_scram (
    .clk                (clk),
    .rst_n              (rst_n),
    .scram_seed_load    (exec_dp_start && !exec_dp_restore),
    .scram_restore      (exec_dp_start && exec_dp_restore),
    .scram_restore_state(exec_dp_scram),
    .scram_step         (beat_event && !exec_dp_start),
    .scram_step_slot_end(slot_done),
    .scram_row          (exec_dp_start ? exec_dp_row : row_q),
    .scram_slot         (scram_slot),
    .scram_keystream    (keystream)
  );

  assign lane_mask = scramble_q ? keystream : '0;
  assign dp_exec_scram = keystream;

  // data-out packing
  logic [WORD_BITS-1:0]  pack_q;
  logic [WORD_BITS-1:0]  pack_word;
  logic                  wr_valid_q;
  logic [BUF_ADDR_W-1:0] wr_addr_q;
  logic [WORD_BITS-1:0]  wr_data_q;
  logic                  wr_land_q;
  logic [SLOT_W-1:0]     wr_slot_q;
  logic                  wr_fire;
  logic                  land_pending_q;
  logic [SLOT_W-1:0]     land_slot_q;
  logic                  land_push;

  always_comb begin
    pack_word = pack_q;
    pack_word[cur_beat_q*DQ_W+:DQ_W] = phy_seq_rdata ^ lane_mask;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_q <= '0;
    end else if (exec_dp_rdata_valid && !din_q) begin
      pack_q <= pack_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
      wr_addr_q <= '0;
      wr_data_q <= '0;
      wr_land_q <= 1'b0;
      wr_slot_q <= '0;
    end else begin
      if (wr_fire) begin
        wr_valid_q <= 1'b0;
      end
      if (exec_dp_rdata_valid && !din_q && word_done) begin
        wr_valid_q <= 1'b1;
        wr_addr_q <= word_addr_of(cur_pos_q);
        wr_data_q <= pack_word;
        wr_land_q <= (cur_pos_q.word == WORD_IDX_W'(WORDS_PER_SLOT - 1));
        wr_slot_q <= cur_pos_q.slot;
      end
    end
  end

  // data-in prefetch
  logic [BUF_ADDR_W-1:0]                    rd_addr_q;
  logic [1:0]                               rd_pending_q;
  logic                                     rd_issue;
  logic                                     rd_fire;
  logic [DIN_FIFO_DEPTH-1:0][WORD_BITS-1:0] din_mem_q;
  logic [DIN_CNT_W-1:0]                     din_count_q;
  logic [DIN_PTR_W-1:0]                     din_rd_q;
  logic [DIN_PTR_W-1:0]                     din_wr_q;
  logic                                     din_push;
  logic                                     din_pop;
  logic [WORD_BITS-1:0]                     din_head;

  assign rd_issue = din_active_q && !exec_dp_stop && (rd_addr_q < BUF_ADDR_W'(BUF_WORDS))
                    && ((DIN_CNT_W'(rd_pending_q) + din_count_q) < DIN_CNT_W'(DIN_FIFO_DEPTH))
                    && !wr_valid_q;
  assign rd_fire = rd_issue && pbuf_seq_ready;
  assign wr_fire = wr_valid_q && pbuf_seq_ready;
  assign din_push = pbuf_seq_rvalid && din_active_q;
  assign din_pop = exec_dp_beat_take && word_done;
  assign din_head = din_mem_q[din_rd_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      din_active_q <= 1'b0;
      rd_addr_q <= '0;
      rd_pending_q <= '0;
      din_count_q <= '0;
      din_rd_q <= '0;
      din_wr_q <= '0;
    end else begin
      rd_pending_q <= rd_pending_q + 2'(rd_fire) - 2'(pbuf_seq_rvalid);
      din_count_q <= din_count_q + DIN_CNT_W'(din_push) - DIN_CNT_W'(din_pop);
      if (rd_fire) begin
        rd_addr_q <= rd_addr_q + 1'b1;
      end
      if (din_push) begin
        din_wr_q <= din_wr_q + 1'b1;
      end
      if (din_pop) begin
        din_rd_q <= din_rd_q + 1'b1;
      end

      // a stopped chunk drops its queue, the next one reads again from its resume word
      if (exec_dp_stop || exec_dp_start) begin
        din_active_q <= exec_dp_start && exec_dp_din;
        din_count_q <= '0;
        din_rd_q <= '0;
        din_wr_q <= '0;
      end
      if (exec_dp_start) begin
        rd_addr_q <= word_addr_of(exec_dp_pos);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (din_push) begin
      din_mem_q[din_wr_q] <= pbuf_seq_rdata;
    end
  end

  assign dp_exec_beat_valid = din_active_q && (din_count_q != '0) && !exec_dp_stop;
  assign dp_exec_beat = din_head[cur_beat_q*DQ_W+:DQ_W] ^ lane_mask;

  // page buffer port
  always_comb begin
    seq_pbuf_req = '0;
    seq_pbuf_req.buf_id = buf_id_q;
    if (wr_valid_q) begin
      seq_pbuf_req.we = 1'b1;
      seq_pbuf_req.addr = wr_addr_q;
      seq_pbuf_req.wdata = wr_data_q;
    end else begin
      seq_pbuf_req.addr = rd_addr_q;
    end
  end

  assign seq_pbuf_valid = wr_valid_q || rd_issue;

  // data mover events
  pnf_seq_dm_evt_t [DM_FIFO_DEPTH-1:0] dm_mem_q;
  logic [DM_CNT_W-1:0]                 dm_count_q;
  logic [DM_PTR_W-1:0]                 dm_rd_q;
  logic [DM_PTR_W-1:0]                 dm_wr_q;
  logic                                dm_push;
  logic                                dm_pop;
  pnf_seq_dm_evt_t                     dm_in;
  logic                                dm_full;

  assign dm_full = (dm_count_q == DM_CNT_W'(DM_FIFO_DEPTH));
  assign land_push = land_pending_q && !dm_full;
  // aborts leave two entries free for slots that are still landing
  assign dm_evt_ready = !land_pending_q && (dm_count_q < DM_CNT_W'(DM_FIFO_DEPTH - 2));
  assign dm_push = land_push || (evt_dm_valid && dm_evt_ready);
  assign dm_pop = seq_dmover_evt_valid && dmover_seq_evt_ready;

  assign dm_in = land_pending_q
                 ? '{kind: DM_SLOT_LANDED, status: ST_SUCCESS, tag: tag_q, buf_id: buf_id_q, slot: land_slot_q,
                    soft_step: soft_step_q, strobe0: strobe0_q}
                 : evt_dm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_pending_q <= 1'b0;
      land_slot_q <= '0;
    end else begin
      if (land_push) begin
        land_pending_q <= 1'b0;
      end
      if (wr_fire && wr_land_q) begin
        land_pending_q <= 1'b1;
        land_slot_q <= wr_slot_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_count_q <= '0;
      dm_rd_q <= '0;
      dm_wr_q <= '0;
    end else begin
      if (dm_push) begin
        dm_wr_q <= dm_wr_q + 1'b1;
      end
      if (dm_pop) begin
        dm_rd_q <= dm_rd_q + 1'b1;
      end
      dm_count_q <= dm_count_q + DM_CNT_W'(dm_push) - DM_CNT_W'(dm_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (dm_push) begin
      dm_mem_q[dm_wr_q] <= dm_in;
    end
  end

  assign seq_dmover_evt_valid = (dm_count_q != '0);
  assign seq_dmover_evt = dm_mem_q[dm_rd_q];
  assign dp_exec_dm_space = (dm_count_q < DM_CNT_W'(DM_FIFO_DEPTH - 1)) && !land_pending_q;
  assign dp_exec_idle = !wr_valid_q && !land_pending_q && (rd_pending_q == '0);

endmodule
