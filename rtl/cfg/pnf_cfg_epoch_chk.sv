module pnf_cfg_epoch_chk
  import pnf_pkg::*;
  import pnf_cfg_pkg::*;
(
  input logic clk,
  // reset also gates the assertions, which lint reads as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n,
  /* verilator lint_on SYNCASYNCNET */

  input logic                   bus_chan_req_valid,
  input logic                   bus_chan_req_write,
  input logic                   bus_chan_req_bank,
  input logic                   bus_chan_req_active,
  input logic [BANK_WORD_W-1:0] bus_chan_req_word,
  // only the commit and copy bit of a written word is checked
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [31:0]            bus_chan_req_wdata,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                   chan_bus_resp_valid,
  input logic                   chan_bus_resp_error,
  // only the epoch and shadow busy bits of a status read are checked
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [31:0]            chan_bus_resp_rdata,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                   chan_bus_init_done,

  input logic [EPOCH_W-1:0] cfg_epoch,
  input logic [1:0]         sched_cfg_bank_busy,
  input logic [1:0]         seq_ram_we,
  input logic [1:0]         retry_ram_we,
  input logic [1:0]         soft_ram_we,
  input logic               seq_cfg_mi_req,
  input logic               seq_cfg_retry_req,
  input logic               table_wait
);

  // the request in flight and what happened during it
  logic                   open_q;
  logic                   commit_q;
  logic                   status_q;
  logic                   quiet_always_q;
  logic                   guarded_q;
  logic                   busy_always_q;
  logic                   moved_q;
  logic                   commit_request;
  logic                   guarded_request;
  logic                   shadow_busy;
  logic                   moved;
  logic [EPOCH_W-1:0]     epoch_past_q;

  assign commit_request = bus_chan_req_write && !bus_chan_req_bank && bus_chan_req_wdata[0]
                        && (bus_chan_req_word == BANK_WORD_W'(REG_CH_COMMIT));
  assign guarded_request = bus_chan_req_write
                         && (bus_chan_req_bank ? !bus_chan_req_active
                                               : (bus_chan_req_wdata[0]
                                                  && (bus_chan_req_word inside
                                                      {BANK_WORD_W'(REG_CH_COMMIT),
                                                       BANK_WORD_W'(REG_CH_COPY)})));
  assign shadow_busy = sched_cfg_bank_busy[!cfg_epoch[0]];
  assign moved = cfg_epoch != epoch_past_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_past_q <= '0;
    end else begin
      epoch_past_q <= cfg_epoch;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      commit_q <= 1'b0;
      status_q <= 1'b0;
      quiet_always_q <= 1'b0;
      guarded_q <= 1'b0;
      busy_always_q <= 1'b0;
      moved_q <= 1'b0;
    end else if (bus_chan_req_valid && !open_q) begin
      open_q <= 1'b1;
      commit_q <= commit_request;
      status_q <= !bus_chan_req_write && !bus_chan_req_bank
                  && (bus_chan_req_word == BANK_WORD_W'(REG_CH_STATUS));
      quiet_always_q <= !shadow_busy;
      guarded_q <= guarded_request;
      busy_always_q <= shadow_busy;
      moved_q <= 1'b0;
    end else if (open_q) begin
      open_q <= !chan_bus_resp_valid;
      busy_always_q <= busy_always_q && shadow_busy;
      quiet_always_q <= quiet_always_q && !shadow_busy;
      moved_q <= moved_q || moved;
    end
  end

  // the epoch moves by one, once, under a commit of this channel
  a_epoch_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    moved |-> open_q && commit_q && !moved_q && (cfg_epoch == epoch_past_q + EPOCH_W'(1)))
  else $error("epoch moved outside a commit");

  a_commit_response :
  assert property (@(posedge clk) disable iff (!rst_n)
    chan_bus_resp_valid && open_q && commit_q |-> chan_bus_resp_error == !(moved_q || moved))
  else $error("commit response disagrees with the epoch");

  // commit, copy and shadow writes against a busy shadow bank are refused
  a_busy_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    chan_bus_resp_valid && open_q && guarded_q && busy_always_q |-> chan_bus_resp_error)
  else $error("write accepted while the shadow bank was busy");

  a_busy_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_busy |=> $stable(cfg_epoch))
  else $error("epoch moved while the shadow bank was busy");

  // a status read shows the epoch, and a free shadow bank as free
  a_status_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
    chan_bus_resp_valid && open_q && status_q
      |-> (chan_bus_resp_rdata[EPOCH_W-1:0] == cfg_epoch) && (!quiet_always_q || !chan_bus_resp_rdata[9]))
  else $error("status read disagrees with the epoch or the shadow busy flag");

  // no table write reaches a bank in use or the active bank
  for (genvar b = 0; b < 2; b++) begin : g_bank
    a_busy_tables :
    assert property (@(posedge clk) disable iff (!rst_n)
      chan_bus_init_done && (sched_cfg_bank_busy[b] || (cfg_epoch[0] == 1'(b)))
        |-> !seq_ram_we[b] && !retry_ram_we[b] && !soft_ram_we[b])
    else $error("table write to bank %0d while busy or active", b);
  end

  // table port sharing
  a_fetch_gap :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cfg_mi_req |=> !seq_cfg_mi_req)
  else $error("sequencer fetched in two clocks in a row");

  a_retry_gap :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cfg_retry_req |=> !seq_cfg_retry_req)
  else $error("sequencer read the retry table in two clocks in a row");

  a_table_wait :
  assert property (@(posedge clk) disable iff (!rst_n) table_wait |=> !table_wait)
  else $error("table access waited more than one clock");

  a_init_no_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) !chan_bus_init_done |-> !seq_cfg_mi_req)
  else $error("sequencer fetched during the reset load");

endmodule

bind pnf_cfg_chan pnf_cfg_epoch_chk u_epoch_chk (
  .clk                (clk),
  .rst_n              (rst_n),
  .bus_chan_req_valid (bus_chan_req_valid),
  .bus_chan_req_write (bus_chan_req_write),
  .bus_chan_req_bank  (bus_chan_req_bank),
  .bus_chan_req_active(bus_chan_req_active),
  .bus_chan_req_word  (bus_chan_req_word),
  .bus_chan_req_wdata (bus_chan_req_wdata),
  .chan_bus_resp_valid(chan_bus_resp_valid),
  .chan_bus_resp_error(chan_bus_resp_error),
  .chan_bus_resp_rdata(chan_bus_resp_rdata),
  .chan_bus_init_done (chan_bus_init_done),
  .cfg_epoch          (cfg_epoch),
  .sched_cfg_bank_busy(sched_cfg_bank_busy),
  .seq_ram_we         ({seq_ram_en && seq_ram_we && seq_ram_addr[SEQ_PC_W],
                        seq_ram_en && seq_ram_we && !seq_ram_addr[SEQ_PC_W]}),
  .retry_ram_we       ({retry_ram_we[1], retry_ram_we[0]}),
  .soft_ram_we        ({soft_ram_we[1], soft_ram_we[0]}),
  .seq_cfg_mi_req     (seq_cfg_mi_req),
  .seq_cfg_retry_req  (seq_cfg_retry_req),
  .table_wait         ((state_q == ST_ACCESS) && access_ram_wait)
);
