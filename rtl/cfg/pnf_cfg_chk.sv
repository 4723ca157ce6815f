module pnf_cfg_chk
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH
) (
  input logic clk,
  input logic rst_n,

  input logic        s_axil_awready,
  input logic        s_axil_wready,
  input logic        s_axil_arready,
  input logic        s_axil_bvalid,
  input logic        s_axil_bready,
  input logic [1:0]  s_axil_bresp,
  input logic        s_axil_rvalid,
  input logic        s_axil_rready,
  input logic [31:0] s_axil_rdata,
  input logic [1:0]  s_axil_rresp,

  input logic        cfg_init_done,
  input logic        cfg_sq_doorbell_valid,
  input logic        cfg_cq_doorbell_valid,
  input logic        cfg_irq_clear,

  input logic             [NUM_CH-1:0]              cfg_ch_abort,
  input logic             [NUM_CH-1:0][EPOCH_W-1:0] cfg_ch_epoch,
  input pnf_profile_t     [NUM_CH-1:0][1:0]         cfg_ch_profile,
  input pnf_entry_table_t [NUM_CH-1:0][1:0]         cfg_ch_entries,
  input logic [NUM_CH-1:0][1:0][RETRY_STEP_W-1:0]   cfg_ch_retry_len,
  input pnf_ldpc_cfg_t    [NUM_CH-1:0][1:0]         cfg_ch_ldpc,
  input logic             [NUM_CH-1:0][1:0]         sched_cfg_bank_busy
);

  // nothing accepted before the reset contents are loaded
  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    !cfg_init_done |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  a_init_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_init_done |=> cfg_init_done);

  // responses held until taken
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
    s_axil_bresp
  ));
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
    s_axil_rdata
  ) && $stable(
    s_axil_rresp
  ));
  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_axil_bvalid && s_axil_rvalid));

  // single-clock pulses
  a_sq_doorbell_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    cfg_sq_doorbell_valid |=> !cfg_sq_doorbell_valid);
  a_cq_doorbell_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    cfg_cq_doorbell_valid |=> !cfg_cq_doorbell_valid);
  a_irq_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_irq_clear |=> !cfg_irq_clear);

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    a_abort_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) cfg_ch_abort[ch] |=> !cfg_ch_abort[ch]);

    // the epoch only steps by one
    a_epoch_step :
    assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      cfg_ch_epoch[ch]
    ) |-> cfg_ch_epoch[ch] == $past(
      cfg_ch_epoch[ch]
    ) + EPOCH_W'(1));

    for (genvar b = 0; b < 2; b++) begin : g_bank
      // a busy bank never changes
      a_busy_bank_frozen :
      assert property (@(posedge clk) disable iff (!rst_n) sched_cfg_bank_busy[ch][b] |=> $stable(
        cfg_ch_profile[ch][b]
      ) && $stable(
        cfg_ch_entries[ch][b]
      ) && $stable(
        cfg_ch_retry_len[ch][b]
      ) && $stable(
        cfg_ch_ldpc[ch][b]
      ));

      // the active bank never changes
      a_active_bank_frozen :
      assert property (@(posedge clk) disable iff (!rst_n)
        cfg_init_done && (cfg_ch_epoch[ch][0] == 1'(b)) |=> $stable(
        cfg_ch_profile[ch][b]
      ) && $stable(
        cfg_ch_entries[ch][b]
      ) && $stable(
        cfg_ch_retry_len[ch][b]
      ) && $stable(
        cfg_ch_ldpc[ch][b]
      ));
    end
  end

endmodule

bind pnf_cfg pnf_cfg_chk #(
  .NUM_CH(NUM_CH)
) u_cfg_chk (
  .clk                  (clk),
  .rst_n                (rst_n),
  .s_axil_awready       (s_axil_awready),
  .s_axil_wready        (s_axil_wready),
  .s_axil_arready       (s_axil_arready),
  .s_axil_bvalid        (s_axil_bvalid),
  .s_axil_bready        (s_axil_bready),
  .s_axil_bresp         (s_axil_bresp),
  .s_axil_rvalid        (s_axil_rvalid),
  .s_axil_rready        (s_axil_rready),
  .s_axil_rdata         (s_axil_rdata),
  .s_axil_rresp         (s_axil_rresp),
  .cfg_init_done        (cfg_init_done),
  .cfg_sq_doorbell_valid(cfg_sq_doorbell_valid),
  .cfg_cq_doorbell_valid(cfg_cq_doorbell_valid),
  .cfg_irq_clear        (cfg_irq_clear),
  .cfg_ch_abort         (cfg_ch_abort),
  .cfg_ch_epoch         (cfg_ch_epoch),
  .cfg_ch_profile       (cfg_ch_profile),
  .cfg_ch_entries       (cfg_ch_entries),
  .cfg_ch_retry_len     (cfg_ch_retry_len),
  .cfg_ch_ldpc          (cfg_ch_ldpc),
  .sched_cfg_bank_busy  (sched_cfg_bank_busy)
);
