module tb_pnf_axi_master;
  import pnf_pkg::*;

  localparam int unsigned NUM_CLIENTS = 2;
  localparam int unsigned OPS_PER_CLIENT = 1500;
  localparam int unsigned WATCHDOG = 400000;
  localparam logic [63:0] READ_BASE = 64'h0000_0001_0000_0000;
  localparam logic [63:0] WRITE_BASE = 64'h0000_0002_0000_0000;
  localparam logic [63:0] CLIENT_STRIDE = 64'h0000_0000_1000_0000;
  localparam int unsigned ERROR_BIT = 20;
  localparam int unsigned RBUF_DEPTH = 4;
  localparam int unsigned R_STALL_START = 9500;
  localparam int unsigned R_STALL_LEN = 1000;
  localparam int unsigned R_STALL_LEAD = 50;
  localparam int unsigned R_WAIT_LIMIT = 16;
  localparam int unsigned DRAIN_START = 20000;

  typedef struct {
    logic [63:0] addr;
    int unsigned len;
    logic        error;
  } burst_t;

  typedef struct {
    logic [63:0]  addr;
    int unsigned  len;
    logic [255:0] data [$];
  } wburst_t;

  logic clk;
  logic rst_n;

  logic            [NUM_CLIENTS-1:0] client_hmem_ar_valid;
  logic            [NUM_CLIENTS-1:0] hmem_client_ar_ready;
  pnf_hmem_req_t   [NUM_CLIENTS-1:0] client_hmem_ar;
  logic            [NUM_CLIENTS-1:0] hmem_client_r_valid;
  logic            [NUM_CLIENTS-1:0] client_hmem_r_ready;
  pnf_hmem_rdata_t [NUM_CLIENTS-1:0] hmem_client_r;
  logic            [NUM_CLIENTS-1:0] client_hmem_aw_valid;
  logic            [NUM_CLIENTS-1:0] hmem_client_aw_ready;
  pnf_hmem_req_t   [NUM_CLIENTS-1:0] client_hmem_aw;
  logic            [NUM_CLIENTS-1:0] client_hmem_w_valid;
  logic            [NUM_CLIENTS-1:0] hmem_client_w_ready;
  pnf_hmem_wdata_t [NUM_CLIENTS-1:0] client_hmem_w;
  logic            [NUM_CLIENTS-1:0] hmem_client_b_valid;
  logic            [NUM_CLIENTS-1:0] client_hmem_b_ready;
  pnf_hmem_wresp_t [NUM_CLIENTS-1:0] hmem_client_b;

  logic                  m_axi_awvalid;
  logic                  m_axi_awready;
  logic [AXI_ID_W-1:0]   m_axi_awid;
  logic [HADDR_W-1:0]    m_axi_awaddr;
  logic [AXI_LEN_W-1:0]  m_axi_awlen;
  logic [2:0]            m_axi_awsize;
  logic [1:0]            m_axi_awburst;
  logic [3:0]            m_axi_awcache;
  logic [2:0]            m_axi_awprot;
  logic                  m_axi_wvalid;
  logic                  m_axi_wready;
  logic [WORD_BITS-1:0]  m_axi_wdata;
  logic [WORD_BYTES-1:0] m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_bvalid;
  logic                  m_axi_bready;
  logic [AXI_ID_W-1:0]   m_axi_bid;
  logic [1:0]            m_axi_bresp;
  logic                  m_axi_arvalid;
  logic                  m_axi_arready;
  logic [AXI_ID_W-1:0]   m_axi_arid;
  logic [HADDR_W-1:0]    m_axi_araddr;
  logic [AXI_LEN_W-1:0]  m_axi_arlen;
  logic [2:0]            m_axi_arsize;
  logic [1:0]            m_axi_arburst;
  logic [3:0]            m_axi_arcache;
  logic [2:0]            m_axi_arprot;
  logic                  m_axi_rvalid;
  logic                  m_axi_rready;
  logic [AXI_ID_W-1:0]   m_axi_rid;
  logic [WORD_BITS-1:0]  m_axi_rdata;
  logic [1:0]            m_axi_rresp;
  logic                  m_axi_rlast;

  // the slave model drives these, and the probe overrides them between clock edges
  logic                slave_rvalid;
  logic [AXI_ID_W-1:0] slave_rid;
  logic                slave_bvalid;
  logic [AXI_ID_W-1:0] slave_bid;
  logic                probe_on;
  logic                probe_rvalid;
  logic [AXI_ID_W-1:0] probe_rid;
  logic                probe_bvalid;
  logic [AXI_ID_W-1:0] probe_bid;

  assign m_axi_rvalid = probe_on ? probe_rvalid : slave_rvalid;
  assign m_axi_rid = probe_on ? probe_rid : slave_rid;
  assign m_axi_bvalid = probe_on ? probe_bvalid : slave_bvalid;
  assign m_axi_bid = probe_on ? probe_bid : slave_bid;

  int unsigned passed;
  int unsigned failed;
  int unsigned cycle;

  pnf_axi_master #(
    .NUM_CLIENTS(NUM_CLIENTS)
  ) dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .client_hmem_ar_valid(client_hmem_ar_valid),
    .hmem_client_ar_ready(hmem_client_ar_ready),
    .client_hmem_ar      (client_hmem_ar),
    .hmem_client_r_valid (hmem_client_r_valid),
    .client_hmem_r_ready (client_hmem_r_ready),
    .hmem_client_r       (hmem_client_r),
    .client_hmem_aw_valid(client_hmem_aw_valid),
    .hmem_client_aw_ready(hmem_client_aw_ready),
    .client_hmem_aw      (client_hmem_aw),
    .client_hmem_w_valid (client_hmem_w_valid),
    .hmem_client_w_ready (hmem_client_w_ready),
    .client_hmem_w       (client_hmem_w),
    .hmem_client_b_valid (hmem_client_b_valid),
    .client_hmem_b_ready (client_hmem_b_ready),
    .hmem_client_b       (hmem_client_b),
    .m_axi_awvalid       (m_axi_awvalid),
    .m_axi_awready       (m_axi_awready),
    .m_axi_awid          (m_axi_awid),
    .m_axi_awaddr        (m_axi_awaddr),
    .m_axi_awlen         (m_axi_awlen),
    .m_axi_awsize        (m_axi_awsize),
    .m_axi_awburst       (m_axi_awburst),
    .m_axi_awcache       (m_axi_awcache),
    .m_axi_awprot        (m_axi_awprot),
    .m_axi_wvalid        (m_axi_wvalid),
    .m_axi_wready        (m_axi_wready),
    .m_axi_wdata         (m_axi_wdata),
    .m_axi_wstrb         (m_axi_wstrb),
    .m_axi_wlast         (m_axi_wlast),
    .m_axi_bvalid        (m_axi_bvalid),
    .m_axi_bready        (m_axi_bready),
    .m_axi_bid           (m_axi_bid),
    .m_axi_bresp         (m_axi_bresp),
    .m_axi_arvalid       (m_axi_arvalid),
    .m_axi_arready       (m_axi_arready),
    .m_axi_arid          (m_axi_arid),
    .m_axi_araddr        (m_axi_araddr),
    .m_axi_arlen         (m_axi_arlen),
    .m_axi_arsize        (m_axi_arsize),
    .m_axi_arburst       (m_axi_arburst),
    .m_axi_arcache       (m_axi_arcache),
    .m_axi_arprot        (m_axi_arprot),
    .m_axi_rvalid        (m_axi_rvalid),
    .m_axi_rready        (m_axi_rready),
    .m_axi_rid           (m_axi_rid),
    .m_axi_rdata         (m_axi_rdata),
    .m_axi_rresp         (m_axi_rresp),
    .m_axi_rlast         (m_axi_rlast)
  );

  function automatic logic [255:0] pattern(input logic [63:0] word_addr);
    logic [255:0] value;
    for (int i = 0; i < 8; i++) begin
      value[32*i +: 32] = word_addr[31:0] * 32'h9e37_79b1 + 32'(i) * 32'h85eb_ca6b + word_addr[63:32];
    end
    return value;
  endfunction

  function automatic logic [255:0] random_word();
    logic [255:0] value;
    for (int i = 0; i < 8; i++) begin
      value[32*i +: 32] = $urandom();
    end
    return value;
  endfunction

  task automatic check(input logic condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endtask

  // slave memory and state
  logic [255:0] memory [logic [63:0]];
  logic [255:0] golden [logic [63:0]];

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [63:0]         addr;
    int unsigned         len;
    int unsigned         beat;
  } slave_burst_t;

  slave_burst_t slave_reads [$];
  slave_burst_t slave_writes [$];
  logic [255:0] slave_wdata [$];
  logic         slave_wlast [$];
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
    int unsigned         due;
  } slave_b_t;
  slave_b_t slave_bq [$];

  int unsigned outstanding_axi;
  int unsigned outstanding_max;

  // client state
  burst_t  exp_read [NUM_CLIENTS][32][$];
  int unsigned exp_read_beat [NUM_CLIENTS][32];
  logic    exp_b [NUM_CLIENTS][32][$];
  wburst_t w_pending [NUM_CLIENTS][$];
  int unsigned w_beat [NUM_CLIENTS];
  int unsigned reads_issued [NUM_CLIENTS];
  int unsigned writes_issued [NUM_CLIENTS];
  int unsigned reads_done [NUM_CLIENTS];
  int unsigned writes_done [NUM_CLIENTS];
  logic [63:0] write_next [NUM_CLIENTS];
  int unsigned stall_start;
  int unsigned stall_len;
  int unsigned ring_writes_in_stall;

  // read stall of client 1 and the drain phase
  int unsigned r1_taken;
  int unsigned r1_popped;
  int unsigned ring_beats_in_r_stall;
  int unsigned r_wait;
  int unsigned r_wait_max;
  int unsigned drain_beats;
  int unsigned drain_waits;
  logic        r1_full_seen;

  // responses taken from the slave, checked at the client port one clock later
  logic [NUM_CLIENTS-1:0] r_next_due;
  logic [NUM_CLIENTS-1:0] b_next_due;
  logic [255:0]           r_next_data;
  logic [HMEM_ID_W-1:0]   b_next_id;

  int unsigned ready_percent;
  logic        saw_read_error;
  logic        saw_write_error;
  logic        release_now;
  int unsigned reset_at;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic logic r_stalled(input int c);
    return (c == 1) && (cycle >= R_STALL_START) && (cycle < R_STALL_START + R_STALL_LEN);
  endfunction

  function automatic logic r_stall_near();
    return (cycle + R_STALL_LEAD >= R_STALL_START) && (cycle < R_STALL_START + R_STALL_LEN);
  endfunction

  // beats of client 1 inside the master, counting those of this clock edge
  function automatic int unsigned client1_held();
    int unsigned taken;
    int unsigned popped;
    taken = r1_taken + ((m_axi_rvalid && m_axi_rready && m_axi_rid[AXI_ID_W-1]) ? 1 : 0);
    popped = r1_popped + ((hmem_client_r_valid[1] && client_hmem_r_ready[1]) ? 1 : 0);
    return taken - popped;
  endfunction

  function automatic logic [1:0] slave_resp(input logic [63:0] addr);
    return addr[ERROR_BIT] ? 2'b10 : 2'b00;
  endfunction

  // axi slave model
  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arready <= 1'b0;
      m_axi_awready <= 1'b0;
      m_axi_wready <= 1'b0;
      slave_rvalid <= 1'b0;
      slave_bvalid <= 1'b0;
    end else begin
      // address handshakes
      if (m_axi_arvalid && m_axi_arready) begin
        slave_burst_t burst;
        burst.id = m_axi_arid;
        burst.addr = m_axi_araddr;
        burst.len = m_axi_arlen;
        burst.beat = 0;
        slave_reads.push_back(burst);
        outstanding_axi++;
        check(m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01 && m_axi_arcache == 4'b0011
              && m_axi_arprot == 3'd0, "ar attributes");
      end
      if (m_axi_awvalid && m_axi_awready) begin
        slave_burst_t burst;
        burst.id = m_axi_awid;
        burst.addr = m_axi_awaddr;
        burst.len = m_axi_awlen;
        burst.beat = 0;
        slave_writes.push_back(burst);
        outstanding_axi++;
        check(m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01 && m_axi_awcache == 4'b0011
              && m_axi_awprot == 3'd0, "aw attributes");
      end
      if (outstanding_axi > outstanding_max) begin
        outstanding_max = outstanding_axi;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        slave_wdata.push_back(m_axi_wdata);
        slave_wlast.push_back(m_axi_wlast);
        check(m_axi_wstrb == '1, "w strobes");
      end
      m_axi_arready <= ($urandom_range(99) < ready_percent);
      m_axi_awready <= ($urandom_range(99) < ready_percent);
      m_axi_wready <= ($urandom_range(99) < ready_percent);

      // write completion in address order
      if (slave_writes.size() != 0 && slave_wdata.size() > slave_writes[0].len) begin
        slave_burst_t burst;
        slave_b_t bresp;
        burst = slave_writes.pop_front();
        for (int i = 0; i <= int'(burst.len); i++) begin
          memory[(burst.addr >> 5) + 64'(i)] = slave_wdata.pop_front();
          check(slave_wlast.pop_front() == (i == int'(burst.len)), "wlast position");
        end
        bresp.id = burst.id;
        bresp.resp = slave_resp(burst.addr);
        bresp.due = cycle + $urandom_range(40);
        slave_bq.push_back(bresp);
      end

      // read data, any id with a burst may go next
      if (!m_axi_rvalid || m_axi_rready) begin
        slave_rvalid <= 1'b0;
        if (m_axi_rvalid) begin
          for (int i = 0; i < slave_reads.size(); i++) begin
            if (slave_reads[i].id == m_axi_rid) begin
              slave_reads[i].beat++;
              if (slave_reads[i].beat > slave_reads[i].len) begin
                slave_reads.delete(i);
                outstanding_axi--;
              end
              break;
            end
          end
        end
        // Around the read stall of client 1 its beats are sent only while its
        // buffer has room, so it fills without a beat left waiting on the bus.
        if (slave_reads.size() != 0 && $urandom_range(99) < ready_percent) begin
          int pick;
          int candidates [$];
          logic [AXI_ID_W-1:0] pick_id;
          logic client1_open;
          client1_open = !r_stall_near() || (client1_held() < RBUF_DEPTH);
          candidates.delete();
          for (int i = 0; i < slave_reads.size(); i++) begin
            if (client1_open || !slave_reads[i].id[AXI_ID_W-1]) begin
              candidates.push_back(i);
            end
          end
          if (candidates.size() != 0) begin
            pick = candidates[$urandom_range(candidates.size() - 1)];
            pick_id = slave_reads[pick].id;
            // oldest burst of that id
            for (int i = 0; i < slave_reads.size(); i++) begin
              if (slave_reads[i].id == pick_id) begin
                pick = i;
                break;
              end
            end
            slave_rvalid <= 1'b1;
            slave_rid <= slave_reads[pick].id;
            m_axi_rdata <= memory.exists((slave_reads[pick].addr >> 5) + 64'(slave_reads[pick].beat))
                           ? memory[(slave_reads[pick].addr >> 5) + 64'(slave_reads[pick].beat)]
                           : pattern((slave_reads[pick].addr >> 5) + 64'(slave_reads[pick].beat));
            m_axi_rresp <= slave_resp(slave_reads[pick].addr);
            m_axi_rlast <= (slave_reads[pick].beat == slave_reads[pick].len);
          end
        end
      end

      // write responses, any id may go next
      if (!m_axi_bvalid || m_axi_bready) begin
        slave_bvalid <= 1'b0;
        if (m_axi_bvalid) begin
          outstanding_axi--;
        end
        if (slave_bq.size() != 0 && $urandom_range(99) < ready_percent) begin
          int pick;
          pick = $urandom_range(slave_bq.size() - 1);
          for (int i = 0; i < slave_bq.size(); i++) begin
            if (slave_bq[i].id == slave_bq[pick].id) begin
              pick = i;
              break;
            end
          end
          if (slave_bq[pick].due <= cycle) begin
            slave_bvalid <= 1'b1;
            slave_bid <= slave_bq[pick].id;
            m_axi_bresp <= slave_bq[pick].resp;
            slave_bq.delete(pick);
          end
        end
      end
    end
  end

  // clients
  always @(posedge clk) begin
    if (!rst_n) begin
      client_hmem_ar_valid <= '0;
      client_hmem_aw_valid <= '0;
      client_hmem_w_valid <= '0;
      client_hmem_r_ready <= '0;
      client_hmem_b_ready <= '0;
      // offered in the clock in which reset ends
      if (release_now) begin
        client_hmem_ar_valid[0] <= 1'b1;
        client_hmem_ar[0] <= '{addr: READ_BASE + 64'h40, len: AXI_LEN_W'(1), id: HMEM_ID_W'(3)};
        client_hmem_aw_valid[1] <= 1'b1;
        client_hmem_aw[1] <= '{addr: write_next[1], len: '0, id: HMEM_ID_W'(7)};
        write_next[1] = write_next[1] + 64'd32;
      end
    end else begin
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        logic stalled;
        stalled = (c == 1) && (cycle >= stall_start) && (cycle < stall_start + stall_len);

        // read data
        if (hmem_client_r_valid[c] && client_hmem_r_ready[c]) begin
          logic [HMEM_ID_W-1:0] id;
          id = hmem_client_r[c].id;
          if (exp_read[c][id].size() == 0) begin
            check(1'b0, $sformatf("client %0d unexpected read id %0d", c, id));
          end else begin
            burst_t burst;
            int unsigned beat;
            burst = exp_read[c][id][0];
            beat = exp_read_beat[c][id];
            check(hmem_client_r[c].data == pattern((burst.addr >> 5) + 64'(beat)),
                  $sformatf("client %0d read data id %0d beat %0d", c, id, beat));
            check(hmem_client_r[c].resp == (burst.error ? 2'b10 : 2'b00), "read resp");
            check(hmem_client_r[c].last == (beat == burst.len), "read last");
            if (burst.error) begin
              saw_read_error = 1'b1;
            end
            if (beat == burst.len) begin
              void'(exp_read[c][id].pop_front());
              exp_read_beat[c][id] = 0;
              reads_done[c]++;
            end else begin
              exp_read_beat[c][id] = beat + 1;
            end
          end
        end
        client_hmem_r_ready[c] <= (($urandom_range(99) < 80) && !r_stalled(c)) || (cycle >= DRAIN_START);

        // write responses
        if (hmem_client_b_valid[c] && client_hmem_b_ready[c]) begin
          logic [HMEM_ID_W-1:0] id;
          id = hmem_client_b[c].id;
          if (exp_b[c][id].size() == 0) begin
            check(1'b0, $sformatf("client %0d unexpected write response id %0d", c, id));
          end else begin
            logic error;
            error = exp_b[c][id].pop_front();
            check(hmem_client_b[c].resp == (error ? 2'b10 : 2'b00), "write resp");
            if (error) begin
              saw_write_error = 1'b1;
            end
            if (c == 0 && cycle >= stall_start && cycle < stall_start + stall_len) begin
              ring_writes_in_stall++;
            end
            writes_done[c]++;
          end
        end
        client_hmem_b_ready[c] <= !stalled && ($urandom_range(99) < 80);

        // read requests
        if (client_hmem_ar_valid[c] && hmem_client_ar_ready[c]) begin
          burst_t burst;
          burst.addr = client_hmem_ar[c].addr;
          burst.len = client_hmem_ar[c].len;
          burst.error = client_hmem_ar[c].addr[ERROR_BIT];
          exp_read[c][client_hmem_ar[c].id].push_back(burst);
          reads_issued[c]++;
          client_hmem_ar_valid[c] <= 1'b0;
        end
        if ((!client_hmem_ar_valid[c] || hmem_client_ar_ready[c])
            && reads_issued[c] + (client_hmem_ar_valid[c] ? 0 : 1) <= OPS_PER_CLIENT
            && $urandom_range(99) < (c == 0 ? 20 : 50)) begin
          int unsigned len;
          int unsigned offset;
          logic [63:0] addr;
          len = (c == 0) ? $urandom_range(3) : $urandom_range(127);
          offset = $urandom_range(127 - len);
          addr = READ_BASE + CLIENT_STRIDE * c + 64'($urandom_range(255)) * 4096 + 64'(offset) * 32;
          if ($urandom_range(99) < 5) begin
            addr[ERROR_BIT] = 1'b1;
          end
          if (!(client_hmem_ar_valid[c] && !hmem_client_ar_ready[c])) begin
            client_hmem_ar_valid[c] <= 1'b1;
            client_hmem_ar[c].addr <= addr;
            client_hmem_ar[c].len <= AXI_LEN_W'(len);
            client_hmem_ar[c].id <= HMEM_ID_W'($urandom_range(31));
          end
        end

        // write requests
        if (client_hmem_aw_valid[c] && hmem_client_aw_ready[c]) begin
          wburst_t burst;
          burst.addr = client_hmem_aw[c].addr;
          burst.len = client_hmem_aw[c].len;
          for (int i = 0; i <= int'(burst.len); i++) begin
            burst.data.push_back(random_word());
            golden[(burst.addr >> 5) + 64'(i)] = burst.data[i];
          end
          w_pending[c].push_back(burst);
          exp_b[c][client_hmem_aw[c].id].push_back(client_hmem_aw[c].addr[ERROR_BIT]);
          writes_issued[c]++;
          client_hmem_aw_valid[c] <= 1'b0;
        end
        if ((!client_hmem_aw_valid[c] || hmem_client_aw_ready[c])
            && writes_issued[c] + (client_hmem_aw_valid[c] ? 0 : 1) <= OPS_PER_CLIENT
            && $urandom_range(99) < (c == 0 ? 10 : 40)) begin
          int unsigned len;
          logic [63:0] addr;
          len = (c == 0) ? 0 : $urandom_range(31);
          if ((write_next[c][11:5] + 7'(len)) < write_next[c][11:5]) begin
            write_next[c] = {write_next[c][63:12] + 52'd1, 12'd0};
          end
          addr = write_next[c];
          write_next[c] = write_next[c] + 64'(len + 1) * 32;
          if ($urandom_range(99) < 5) begin
            addr[ERROR_BIT] = 1'b1;
          end
          client_hmem_aw_valid[c] <= 1'b1;
          client_hmem_aw[c].addr <= addr;
          client_hmem_aw[c].len <= AXI_LEN_W'(len);
          client_hmem_aw[c].id <= HMEM_ID_W'($urandom_range(31));
        end

        // write data in request order
        if (client_hmem_w_valid[c] && hmem_client_w_ready[c]) begin
          w_beat[c]++;
          if (w_beat[c] > w_pending[c][0].len) begin
            void'(w_pending[c].pop_front());
            w_beat[c] = 0;
          end
          client_hmem_w_valid[c] <= 1'b0;
        end
        if (!(client_hmem_w_valid[c] && !hmem_client_w_ready[c]) && w_pending[c].size() != 0
            && $urandom_range(99) < 85) begin
          client_hmem_w_valid[c] <= 1'b1;
          client_hmem_w[c].data <= w_pending[c][0].data[w_beat[c]];
          client_hmem_w[c].strb <= '1;
          client_hmem_w[c].last <= (w_beat[c] == w_pending[c][0].len);
        end
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // read stall, drain phase and response latency
  always @(posedge clk) begin
    if (!rst_n) begin
      r1_taken <= 0;
      r1_popped <= 0;
      r_wait <= 0;
      r_next_due <= '0;
      b_next_due <= '0;
    end else begin
      if (m_axi_rvalid && m_axi_rready && m_axi_rid[AXI_ID_W-1]) begin
        r1_taken <= r1_taken + 1;
      end
      if (hmem_client_r_valid[1] && client_hmem_r_ready[1]) begin
        r1_popped <= r1_popped + 1;
      end

      if (r_stalled(1)) begin
        if (r1_taken - r1_popped == RBUF_DEPTH) begin
          r1_full_seen <= 1'b1;
        end
        if (r1_full_seen && hmem_client_r_valid[0] && client_hmem_r_ready[0]) begin
          ring_beats_in_r_stall <= ring_beats_in_r_stall + 1;
        end
        if (m_axi_rvalid && !m_axi_rready) begin
          r_wait <= r_wait + 1;
          if (r_wait + 1 > r_wait_max) begin
            r_wait_max <= r_wait + 1;
          end
        end else begin
          r_wait <= 0;
        end
      end

      if (cycle >= DRAIN_START + 10) begin
        if (m_axi_rvalid && m_axi_rready) begin
          drain_beats <= drain_beats + 1;
        end
        if (m_axi_rvalid && !m_axi_rready) begin
          drain_waits <= drain_waits + 1;
        end
      end

      // a response taken while its client buffer is empty reaches the client in the next clock
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        if (r_next_due[c]) begin
          check(hmem_client_r_valid[c] && hmem_client_r[c].data == r_next_data,
                $sformatf("client %0d read beat offered in the clock after it was taken", c));
        end
        if (b_next_due[c]) begin
          check(hmem_client_b_valid[c] && hmem_client_b[c].id == b_next_id,
                $sformatf("client %0d write response offered in the clock after it was taken", c));
        end
      end
      r_next_due <= '0;
      b_next_due <= '0;
      if (m_axi_rvalid && m_axi_rready && !hmem_client_r_valid[m_axi_rid[AXI_ID_W-1]]) begin
        r_next_due[m_axi_rid[AXI_ID_W-1]] <= 1'b1;
        r_next_data <= m_axi_rdata;
      end
      if (m_axi_bvalid && m_axi_bready && !hmem_client_b_valid[m_axi_bid[AXI_ID_W-1]]) begin
        b_next_due[m_axi_bid[AXI_ID_W-1]] <= 1'b1;
        b_next_id <= m_axi_bid[HMEM_ID_W-1:0];
      end
    end
  end

  // The slave's valid and id change between clock edges here and are restored
  // before the next edge. The readies must not follow them.
  always @(negedge clk) begin
    if (rst_n) begin
      logic rready_before;
      logic bready_before;
      logic steady;
      rready_before = m_axi_rready;
      bready_before = m_axi_bready;
      steady = 1'b1;
      for (int pattern_index = 0; pattern_index < 3; pattern_index++) begin
        probe_rvalid = (pattern_index == 0) ? !slave_rvalid : 1'b1;
        probe_bvalid = (pattern_index == 0) ? !slave_bvalid : 1'b1;
        probe_rid = {pattern_index == 2, ~slave_rid[AXI_ID_W-2:0]};
        probe_bid = {pattern_index == 2, ~slave_bid[AXI_ID_W-2:0]};
        probe_on = 1'b1;
        #1;
        steady &= (m_axi_rready == rready_before) && (m_axi_bready == bready_before);
      end
      probe_on = 1'b0;
      #1;
      steady &= (m_axi_rready == rready_before) && (m_axi_bready == bready_before);
      // a reset asserted at this edge clears the readies through their flops
      if (rst_n) begin
        check(steady, "rready and bready hold while rvalid, rid, bvalid and bid change between edges");
      end
    end
  end

  task automatic check_closed(input string when);
    check((hmem_client_ar_ready == '0) && (hmem_client_aw_ready == '0) && (hmem_client_w_ready == '0)
          && !m_axi_rready && !m_axi_bready, {"every ready low ", when});
    check(!m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && (hmem_client_r_valid == '0)
          && (hmem_client_b_valid == '0), {"every valid low ", when});
  endtask

  // reset in mid-traffic, every burst in flight is forgotten
  task automatic reset_in_traffic();
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    check_closed("as reset is asserted");
    repeat (3) begin
      @(negedge clk);
      check_closed("in reset");
    end
    check(outstanding_axi != 0, "bursts in flight at reset");
    slave_reads.delete();
    slave_writes.delete();
    slave_wdata.delete();
    slave_wlast.delete();
    slave_bq.delete();
    outstanding_axi = 0;
    memory.delete();
    golden.delete();
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      w_pending[c].delete();
      w_beat[c] = 0;
      reads_done[c] = reads_issued[c];
      writes_done[c] = writes_issued[c];
      for (int i = 0; i < 32; i++) begin
        exp_read[c][i].delete();
        exp_read_beat[c][i] = 0;
        exp_b[c][i].delete();
      end
    end

    // requests offered in the first clock after reset
    release_now = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    release_now = 1'b0;
    check(client_hmem_ar_valid[0] && client_hmem_aw_valid[1], "requests offered in the first clock");
    check_closed("in the first clock");
    @(negedge clk);
    check(hmem_client_ar_ready[0] || hmem_client_aw_ready[1], "a request ready in the second clock");
  endtask

  initial begin
    int unsigned seed;
    logic all_done;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    cycle = 0;
    outstanding_axi = 0;
    outstanding_max = 0;
    ring_writes_in_stall = 0;
    ring_beats_in_r_stall = 0;
    r_wait_max = 0;
    r1_full_seen = 1'b0;
    drain_beats = 0;
    drain_waits = 0;
    probe_on = 1'b0;
    saw_read_error = 1'b0;
    saw_write_error = 1'b0;
    release_now = 1'b0;
    reset_at = 12000 + $urandom_range(2000);
    ready_percent = 70;
    stall_start = 6000;
    stall_len = 3000;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      write_next[c] = WRITE_BASE + CLIENT_STRIDE * c;
      w_beat[c] = 0;
      reads_issued[c] = 0;
      writes_issued[c] = 0;
      reads_done[c] = 0;
      writes_done[c] = 0;
      for (int i = 0; i < 32; i++) begin
        exp_read_beat[c][i] = 0;
      end
    end
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    all_done = 1'b0;
    while (!all_done && cycle < WATCHDOG) begin
      @(posedge clk);
      if (cycle == reset_at) begin
        reset_in_traffic();
      end
      if (cycle == 20000) begin
        ready_percent = 100;
      end
      all_done = 1'b1;
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        if (reads_done[c] < OPS_PER_CLIENT || writes_done[c] < OPS_PER_CLIENT) begin
          all_done = 1'b0;
        end
      end
    end
    check(all_done, "every burst completed before the watchdog");
    repeat (50) @(posedge clk);

    foreach (golden[addr]) begin
      check(memory.exists(addr) && memory[addr] == golden[addr],
            $sformatf("memory word %h", addr));
    end
    // the limit must be reached, not only kept
    check(outstanding_max == HMEM_MAX_OUTSTANDING,
          $sformatf("outstanding bursts peak %0d", outstanding_max));
    check(ring_writes_in_stall > 0, "ring client writes complete while the other client stalls its responses");
    check(r1_full_seen, "client 1 buffer full during its read stall");
    check(ring_beats_in_r_stall > 0,
          "ring client read beats arrive while client 1 stalls with a full buffer");
    check(r_wait_max <= R_WAIT_LIMIT,
          $sformatf("longest R channel wait during the read stall %0d clocks", r_wait_max));
    check(drain_beats > 1000 && drain_waits == 0,
          $sformatf("R channel never waits while the clients drain (%0d beats, %0d waits)",
                    drain_beats, drain_waits));
    check(saw_read_error && saw_write_error, "error responses seen");
    $display("outstanding peak %0d, ring write responses during stall %0d", outstanding_max, ring_writes_in_stall);
    $display("ring read beats during read stall %0d, longest R wait %0d, drain phase %0d beats %0d waits",
             ring_beats_in_r_stall, r_wait_max, drain_beats, drain_waits);
    if (failed == 0) begin
      $display("PASS tb_pnf_axi_master seed %0d", seed);
    end else begin
      $display("FAIL tb_pnf_axi_master seed %0d", seed);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
