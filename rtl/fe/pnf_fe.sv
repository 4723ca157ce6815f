module pnf_fe
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_CE = RING_NUM_CE
) (
  input  logic clk,
  input  logic rst_n,

  // descriptors from the host adapter
  input  logic      host_fe_desc_valid,
  output logic      fe_host_desc_ready,
  input  pnf_desc_t host_fe_desc,

  // completion entries to the host adapter
  output logic     fe_host_cqe_valid,
  input  logic     host_fe_cqe_ready,
  output pnf_cqe_t fe_host_cqe,

  // tags of completion entries that have reached the host
  input  logic             host_fe_free_valid,
  input  logic [TAG_W-1:0] host_fe_free_tag,

  // scheduler intake
  output logic             fe_sched_valid,
  input  logic             sched_fe_ready,
  output pnf_sched_entry_t fe_sched_entry,

  // intake rejects
  output logic      fe_cmpl_valid,
  input  logic      cmpl_fe_ready,
  output pnf_done_t fe_cmpl_done,

  // completion records
  input  logic          cmpl_fe_rec_valid,
  output logic          fe_cmpl_rec_ready,
  input  pnf_cmpl_rec_t cmpl_fe_rec,

  // descriptor reads by the data mover
  input  logic             dmover_fe_desc_valid,
  output logic             fe_dmover_desc_ready,
  input  logic [TAG_W-1:0] dmover_fe_desc_tag,
  output logic             fe_dmover_desc_rvalid,
  output pnf_desc_t        fe_dmover_desc,

  // configuration
  input  logic                          cfg_init_done,
  input  logic [NUM_CH-1:0]             cfg_ch_offline,
  input  logic [NUM_CH-1:0][NUM_CE-1:0] cfg_ch_ce_enable,
  input  pnf_irq_cfg_t                  cfg_irq,
  input  logic                          cfg_irq_clear,
  output logic                          fe_cfg_irq_status,
  output logic [8:0]                    fe_cfg_tags_free,
  input  logic                          host_fe_error,

  output logic irq
);

  localparam int unsigned DESC_BITS = $bits(pnf_desc_t);
  localparam int unsigned COUNT_W = TAG_W + 1;
  localparam int unsigned SG_MAX = 32;
  localparam int unsigned CH_IDX_W = $clog2(NUM_CH);
  localparam int unsigned CE_IDX_W = $clog2(NUM_CE);

  // tag pool
  logic [TAG_W-1:0]   free_list_q [NUM_TAGS];
  logic [TAG_W-1:0]   free_rd_ptr_q;
  logic [TAG_W-1:0]   free_wr_ptr_q;
  logic [COUNT_W-1:0] free_count_q;
  logic [TAG_W-1:0]   alloc_tag;
  logic               tag_alloc;
  logic               tag_release;
  logic [CID_W-1:0]   cid_table_q [NUM_TAGS];
  logic               read_table_q [NUM_TAGS];
  logic [T_LEVEL_W-1:0] level_table_q [NUM_TAGS];
  logic [31:0]        cqe_info;

  // intake
  logic             desc_accept;
  logic             stage_valid_q;
  logic             stage_to_sched_q;
  logic             stage_leaving;
  pnf_sched_entry_t stage_entry_q;
  pnf_done_t        stage_done_q;
  logic             check_invalid;
  logic             check_offline;
  logic             opcode_known;
  logic             is_data_op;
  logic             ch_ok;
  logic             ce_ok;
  pnf_opclass_e     opclass;
  pnf_status_e      reject_status;

  // descriptor read port
  logic                 desc_rd_accept;
  logic                 desc_rd_pipe_q;
  logic                 desc_rvalid_q;
  logic [DESC_BITS-1:0] desc_ram_rdata;
  pnf_desc_t            desc_rdata_q;

  // completions
  logic          rec_accept;
  logic          cqe_valid_q;
  pnf_cqe_t      cqe_q;
  logic          cqe_accept;

  // interrupt coalescing
  logic [7:0]  pending_q;
  logic [7:0]  pending_next;
  logic [15:0] timer_q;
  logic [7:0]  threshold;
  logic        count_hit;
  logic        timer_hit;
  logic        irq_fire;
  logic        irq_status_q;
  logic        host_error_q;
  logic        host_error_rise;

  // tag pool
  assign alloc_tag = free_list_q[free_rd_ptr_q];
  assign tag_alloc = desc_accept;
  assign tag_release = host_fe_free_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_TAGS; i++) begin
        free_list_q[i] <= TAG_W'(i);
      end
      free_rd_ptr_q <= '0;
      free_wr_ptr_q <= '0;
      free_count_q <= COUNT_W'(NUM_TAGS);
    end else begin
      if (tag_alloc) begin
        free_rd_ptr_q <= free_rd_ptr_q + TAG_W'(1);
      end
      if (tag_release) begin
        free_list_q[free_wr_ptr_q] <= host_fe_free_tag;
        free_wr_ptr_q <= free_wr_ptr_q + TAG_W'(1);
      end
      if (tag_alloc && !tag_release) begin
        free_count_q <= free_count_q - COUNT_W'(1);
      end else if (!tag_alloc && tag_release) begin
        free_count_q <= free_count_q + COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (desc_accept) begin
      cid_table_q[alloc_tag] <= host_fe_desc.cid;
      read_table_q[alloc_tag] <= (host_fe_desc.opcode == OPC_READ);
      level_table_q[alloc_tag] <= host_fe_desc.t_level;
    end
  end

  assign fe_cfg_tags_free = free_count_q;

  // intake checks
  always_comb begin
    opcode_known = 1'b1;
    opclass = CLS_READ;
    unique case (host_fe_desc.opcode)
      OPC_READ: opclass = CLS_READ;
      OPC_PROGRAM: opclass = CLS_PROGRAM;
      OPC_ERASE: opclass = CLS_ERASE;
      OPC_READ_ID: opclass = CLS_READ_ID;
      OPC_READ_STATUS: opclass = CLS_STATUS;
      OPC_RESET_LUN: opclass = CLS_RESET;
      OPC_SET_FEATURE: opclass = CLS_FEATURE;
      default: opcode_known = 1'b0;
    endcase

    is_data_op = (host_fe_desc.opcode == OPC_READ) || (host_fe_desc.opcode == OPC_PROGRAM);
    ch_ok = 32'(host_fe_desc.ch) < NUM_CH;
    ce_ok = (32'(host_fe_desc.ce) < NUM_CE) && ch_ok &&
            cfg_ch_ce_enable[host_fe_desc.ch[CH_IDX_W-1:0]][host_fe_desc.ce[CE_IDX_W-1:0]];

    check_invalid = !opcode_known || !ch_ok || !ce_ok;
    if (is_data_op) begin
      if ((host_fe_desc.t_level == '0) ||
          ((32'(host_fe_desc.t_level) > T_LEVEL_MAX) && (host_fe_desc.t_level != ECC_LDPC))) begin
        check_invalid = 1'b1;
      end
      if ((host_fe_desc.data_ptr[4:0] != '0) || (host_fe_desc.meta_ptr[4:0] != '0)) begin
        check_invalid = 1'b1;
      end
      if (host_fe_desc.flags[FLAG_SG] &&
          ((host_fe_desc.sg_count == '0) || (32'(host_fe_desc.sg_count) > SG_MAX))) begin
        check_invalid = 1'b1;
      end
    end
    check_offline = ch_ok && cfg_ch_offline[host_fe_desc.ch[CH_IDX_W-1:0]];
    reject_status = check_invalid ? ST_INVALID : ST_OFFLINE;
  end

  // intake stage
  assign stage_leaving = stage_to_sched_q ? sched_fe_ready : cmpl_fe_ready;
  assign fe_host_desc_ready = cfg_init_done && (free_count_q != '0) &&
                              (!stage_valid_q || stage_leaving);
  assign desc_accept = host_fe_desc_valid && fe_host_desc_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_to_sched_q <= 1'b0;
      stage_entry_q <= '0;
      stage_done_q <= '0;
    end else if (desc_accept) begin
      stage_valid_q <= 1'b1;
      stage_to_sched_q <= !check_invalid && !check_offline;
      stage_entry_q <= '{
        tag: alloc_tag,
        opclass: opclass,
        lun: '{ch: host_fe_desc.ch, ce: host_fe_desc.ce, lun: host_fe_desc.lun},
        block: host_fe_desc.block,
        page: host_fe_desc.page,
        t_level: host_fe_desc.t_level,
        scramble: host_fe_desc.flags[FLAG_SCRAMBLE],
        multi_plane: host_fe_desc.flags[FLAG_MULTI_PLANE],
        feat_addr: host_fe_desc.feat_addr,
        feat_param: host_fe_desc.feat_param
      };
      stage_done_q <= '{
        tag: alloc_tag,
        status: reject_status,
        lun_valid: 1'b0,
        glun: {host_fe_desc.ch, host_fe_desc.ce, host_fe_desc.lun},
        retry_steps: '0,
        max_corrected: '0,
        fail_map: '0,
        info: '0
      };
    end else if (stage_valid_q && stage_leaving) begin
      stage_valid_q <= 1'b0;
    end
  end

  assign fe_sched_valid = stage_valid_q && stage_to_sched_q;
  assign fe_sched_entry = stage_entry_q;
  assign fe_cmpl_valid = stage_valid_q && !stage_to_sched_q;
  assign fe_cmpl_done = stage_done_q;

  // command ram, read two clocks after the request
  assign fe_dmover_desc_ready = cfg_init_done;
  assign desc_rd_accept = dmover_fe_desc_valid && fe_dmover_desc_ready;

  pnf_ram_1r1w #(
    .DEPTH(NUM_TAGS),
    .WIDTH(DESC_BITS)
  ) u_cmd_ram (
    .clk      (clk),
    .ram_we   (desc_accept),
    .ram_waddr(alloc_tag),
    .ram_wdata(host_fe_desc),
    .ram_re   (desc_rd_accept),
    .ram_raddr(dmover_fe_desc_tag),
    .ram_rdata(desc_ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_rd_pipe_q <= 1'b0;
      desc_rvalid_q <= 1'b0;
    end else begin
      desc_rd_pipe_q <= desc_rd_accept;
      desc_rvalid_q <= desc_rd_pipe_q;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_rd_pipe_q) begin
      desc_rdata_q <= desc_ram_rdata;
    end
  end

  assign fe_dmover_desc_rvalid = desc_rvalid_q;
  assign fe_dmover_desc = desc_rdata_q;

  // completion entries
  // A read's info always carries its level, whichever unit completed it, and the decoder's
  // iteration count and soft flag from the data mover.
  always_comb begin
    cqe_info = cmpl_fe_rec.info;
    if (read_table_q[cmpl_fe_rec.tag]) begin
      cqe_info = '0;
      cqe_info[T_LEVEL_W-1:0] = level_table_q[cmpl_fe_rec.tag];
      cqe_info[8+:LDPC_ITER_W] = cmpl_fe_rec.info[8+:LDPC_ITER_W];
      cqe_info[INFO_SOFT_BIT] = cmpl_fe_rec.info[INFO_SOFT_BIT];
    end
  end

  assign fe_cmpl_rec_ready = cfg_init_done && (!cqe_valid_q || host_fe_cqe_ready);
  assign rec_accept = cmpl_fe_rec_valid && fe_cmpl_rec_ready;
  assign cqe_accept = cqe_valid_q && host_fe_cqe_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cqe_valid_q <= 1'b0;
      cqe_q <= '0;
    end else if (rec_accept) begin
      cqe_valid_q <= 1'b1;
      cqe_q <= '{
        rsvd3: '0,
        sq_head: '0,
        info: cqe_info,
        fail_map: cmpl_fe_rec.fail_map,
        max_corrected: cmpl_fe_rec.max_corrected,
        retry_steps: cmpl_fe_rec.retry_steps,
        phase: 1'b0,
        rsvd0: '0,
        status: cmpl_fe_rec.status,
        tag: cmpl_fe_rec.tag,
        cid: cid_table_q[cmpl_fe_rec.tag]
      };
    end else if (cqe_accept) begin
      cqe_valid_q <= 1'b0;
    end
  end

  assign fe_host_cqe_valid = cqe_valid_q;
  assign fe_host_cqe = cqe_q;

  // interrupt coalescing
  assign pending_next = (tag_release && (pending_q != '1)) ? pending_q + 8'd1 : pending_q;
  assign threshold = (cfg_irq.count_threshold <= 8'd1) ? 8'd1 : cfg_irq.count_threshold;
  assign count_hit = (pending_next != '0) && (pending_next >= threshold);
  assign timer_hit = (pending_q != '0) && (cfg_irq.timer != '0) &&
                     ({1'b0, timer_q} >= ({1'b0, cfg_irq.timer} - 17'd1));
  assign irq_fire = count_hit || timer_hit;

  // a ring error raises the interrupt status once, when it appears
  assign host_error_rise = host_fe_error && !host_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      timer_q <= '0;
      irq_status_q <= 1'b0;
      host_error_q <= 1'b0;
    end else begin
      host_error_q <= host_fe_error;
      if (irq_fire) begin
        pending_q <= '0;
        timer_q <= '0;
      end else begin
        pending_q <= pending_next;
        if ((pending_q != '0) && (timer_q != '1)) begin
          timer_q <= timer_q + 16'd1;
        end else if (pending_q == '0) begin
          timer_q <= '0;
        end
      end
      if (irq_fire || host_error_rise) begin
        irq_status_q <= 1'b1;
      end else if (cfg_irq_clear) begin
        irq_status_q <= 1'b0;
      end
    end
  end

  assign fe_cfg_irq_status = irq_status_q;
  assign irq = irq_status_q && cfg_irq.enable;

endmodule
