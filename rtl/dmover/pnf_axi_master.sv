module pnf_axi_master
  import pnf_pkg::*;
#(
  parameter int unsigned NUM_CLIENTS = 2
) (
  input  logic clk,
  input  logic rst_n,

  // client ports, client 0 has the reserved slots of the ring interface
  input  logic            [NUM_CLIENTS-1:0] client_hmem_ar_valid,
  output logic            [NUM_CLIENTS-1:0] hmem_client_ar_ready,
  input  pnf_hmem_req_t   [NUM_CLIENTS-1:0] client_hmem_ar,
  output logic            [NUM_CLIENTS-1:0] hmem_client_r_valid,
  input  logic            [NUM_CLIENTS-1:0] client_hmem_r_ready,
  output pnf_hmem_rdata_t [NUM_CLIENTS-1:0] hmem_client_r,
  input  logic            [NUM_CLIENTS-1:0] client_hmem_aw_valid,
  output logic            [NUM_CLIENTS-1:0] hmem_client_aw_ready,
  input  pnf_hmem_req_t   [NUM_CLIENTS-1:0] client_hmem_aw,
  input  logic            [NUM_CLIENTS-1:0] client_hmem_w_valid,
  output logic            [NUM_CLIENTS-1:0] hmem_client_w_ready,
  input  pnf_hmem_wdata_t [NUM_CLIENTS-1:0] client_hmem_w,
  output logic            [NUM_CLIENTS-1:0] hmem_client_b_valid,
  input  logic            [NUM_CLIENTS-1:0] client_hmem_b_ready,
  output pnf_hmem_wresp_t [NUM_CLIENTS-1:0] hmem_client_b,

  // axi4 master
  output logic                  m_axi_awvalid,
  input  logic                  m_axi_awready,
  output logic [AXI_ID_W-1:0]   m_axi_awid,
  output logic [HADDR_W-1:0]    m_axi_awaddr,
  output logic [AXI_LEN_W-1:0]  m_axi_awlen,
  output logic [2:0]            m_axi_awsize,
  output logic [1:0]            m_axi_awburst,
  output logic [3:0]            m_axi_awcache,
  output logic [2:0]            m_axi_awprot,
  output logic                  m_axi_wvalid,
  input  logic                  m_axi_wready,
  output logic [WORD_BITS-1:0]  m_axi_wdata,
  output logic [WORD_BYTES-1:0] m_axi_wstrb,
  output logic                  m_axi_wlast,
  input  logic                  m_axi_bvalid,
  output logic                  m_axi_bready,
  input  logic [AXI_ID_W-1:0]   m_axi_bid,
  input  logic [1:0]            m_axi_bresp,
  output logic                  m_axi_arvalid,
  input  logic                  m_axi_arready,
  output logic [AXI_ID_W-1:0]   m_axi_arid,
  output logic [HADDR_W-1:0]    m_axi_araddr,
  output logic [AXI_LEN_W-1:0]  m_axi_arlen,
  output logic [2:0]            m_axi_arsize,
  output logic [1:0]            m_axi_arburst,
  output logic [3:0]            m_axi_arcache,
  output logic [2:0]            m_axi_arprot,
  input  logic                  m_axi_rvalid,
  output logic                  m_axi_rready,
  input  logic [AXI_ID_W-1:0]   m_axi_rid,
  input  logic [WORD_BITS-1:0]  m_axi_rdata,
  input  logic [1:0]            m_axi_rresp,
  input  logic                  m_axi_rlast
);
  localparam int unsigned CLIENT_W = (NUM_CLIENTS > 1) ? $clog2(NUM_CLIENTS) : 1;
  localparam int unsigned NUM_REQ = 2 * NUM_CLIENTS;
  localparam int unsigned REQ_W = $clog2(NUM_REQ);
  localparam int unsigned SLOT_CNT_W = $clog2(HMEM_MAX_OUTSTANDING + 1);
  localparam int unsigned RESERVED_SLOTS = 4;
  localparam int unsigned RBUF_DEPTH = 4;
  localparam int unsigned BBUF_DEPTH = HMEM_MAX_OUTSTANDING - RESERVED_SLOTS * (NUM_CLIENTS - 1);
  localparam int unsigned ADDR_FIFO_DEPTH = 2;
  localparam int unsigned WOUT_DEPTH = 2;
  localparam logic [2:0] AXI_SIZE_32B = 3'd5;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;

  typedef struct packed {
    logic [AXI_ID_W-1:0]  id;
    logic [HADDR_W-1:0]   addr;
    logic [AXI_LEN_W-1:0] len;
  } addr_beat_t;

  typedef struct packed {
    logic [WORD_BITS-1:0]  data;
    logic [WORD_BYTES-1:0] strb;
    logic                  last;
  } wdata_beat_t;

  // ports stay closed until the clock after reset
  logic open_q;

  // outstanding bursts per client
  logic [NUM_CLIENTS-1:0][SLOT_CNT_W-1:0] slots_used_q;
  logic [SLOT_CNT_W+1:0]                  slots_total;
  logic [NUM_CLIENTS-1:0]                 slot_credit;
  logic [NUM_CLIENTS-1:0]                 slot_take;
  logic [NUM_CLIENTS-1:0]                 r_slot_free;
  logic [NUM_CLIENTS-1:0]                 b_slot_free;

  // address arbitration, requester 2c reads and 2c+1 writes of client c
  logic [NUM_REQ-1:0] addr_req_valid;
  logic [NUM_REQ-1:0] addr_req_enable;
  logic [NUM_REQ-1:0] addr_req_ready;
  logic               addr_grant_valid;
  logic [REQ_W-1:0]   addr_grant_index;
  logic [CLIENT_W-1:0] grant_client;
  logic               grant_write;
  pnf_hmem_req_t      grant_req;
  addr_beat_t         grant_beat;

  logic       ar_push_ready;
  logic       ar_pop_valid;
  addr_beat_t ar_pop_data;
  logic       aw_push_ready;
  logic       aw_pop_valid;
  addr_beat_t aw_pop_data;

  // write data order
  logic                wq_push_ready;
  logic                wq_pop_valid;
  logic                wq_pop_ready;
  logic [CLIENT_W-1:0] wq_head;
  logic                wout_push_valid;
  logic                wout_push_ready;
  wdata_beat_t         wout_push_data;
  logic                wout_pop_valid;
  wdata_beat_t         wout_pop_data;

  // response buffers
  logic [CLIENT_W-1:0]    r_client;
  logic [CLIENT_W-1:0]    b_client;
  logic [NUM_CLIENTS-1:0] rbuf_push_valid;
  logic [NUM_CLIENTS-1:0] rbuf_push_ready;
  logic [NUM_CLIENTS-1:0] bbuf_push_ready;
  pnf_hmem_rdata_t        r_beat;
  pnf_hmem_wresp_t        b_beat;
  logic                   r_take;
  logic                   r_direct;

  pnf_hmem_rdata_t [NUM_CLIENTS-1:0] rbuf_push_data;

  // read spill register
  logic                spill_valid_q;
  logic [CLIENT_W-1:0] spill_client_q;
  pnf_hmem_rdata_t     spill_beat_q;
  logic                spill_load;
  logic                spill_drain;

  // credits
  // A client may take a slot while the slots left over exceed what the other
  // clients still hold in reserve, so every client can always reach its
  // reserved count.
  always_comb begin
    slots_total = '0;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      slots_total = slots_total + (SLOT_CNT_W + 2)'(slots_used_q[c]);
    end
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      logic [SLOT_CNT_W+1:0] held_back;
      held_back = '0;
      for (int o = 0; o < NUM_CLIENTS; o++) begin
        if ((o != c) && (32'(slots_used_q[o]) < RESERVED_SLOTS)) begin
          held_back = held_back + (SLOT_CNT_W + 2)'(RESERVED_SLOTS - 32'(slots_used_q[o]));
        end
      end
      slot_credit[c] = (32'(slots_total) + 32'(held_back)) < HMEM_MAX_OUTSTANDING;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      addr_req_valid[2*c] = client_hmem_ar_valid[c];
      addr_req_valid[2*c+1] = client_hmem_aw_valid[c];
      addr_req_enable[2*c] = open_q && slot_credit[c] && ar_push_ready;
      addr_req_enable[2*c+1] = open_q && slot_credit[c] && aw_push_ready && wq_push_ready;
      hmem_client_ar_ready[c] = addr_req_ready[2*c];
      hmem_client_aw_ready[c] = addr_req_ready[2*c+1];
    end
  end

  pnf_dmover_arb #(
    .N(NUM_REQ)
  ) u_addr_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_valid  (addr_req_valid),
    .req_enable (addr_req_enable),
    .req_ready  (addr_req_ready),
    .grant_valid(addr_grant_valid),
    .grant_index(addr_grant_index)
  );

  assign grant_client = CLIENT_W'(addr_grant_index >> 1);
  assign grant_write = addr_grant_index[0];
  assign grant_req = grant_write ? client_hmem_aw[grant_client] : client_hmem_ar[grant_client];
  assign grant_beat = '{
    id: {grant_client, grant_req.id},
    addr: grant_req.addr,
    len: grant_req.len
  };

  always_comb begin
    slot_take = '0;
    if (addr_grant_valid) begin
      slot_take[grant_client] = 1'b1;
    end
  end

  // address channels
  pnf_dmover_fifo #(
    .WIDTH($bits(addr_beat_t)),
    .DEPTH(ADDR_FIFO_DEPTH)
  ) u_ar_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(addr_grant_valid && !grant_write),
    .push_ready(ar_push_ready),
    .push_data (grant_beat),
    .pop_valid (ar_pop_valid),
    .pop_ready (m_axi_arready),
    .pop_data  (ar_pop_data)
  );

  pnf_dmover_fifo #(
    .WIDTH($bits(addr_beat_t)),
    .DEPTH(ADDR_FIFO_DEPTH)
  ) u_aw_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(addr_grant_valid && grant_write),
    .push_ready(aw_push_ready),
    .push_data (grant_beat),
    .pop_valid (aw_pop_valid),
    .pop_ready (m_axi_awready),
    .pop_data  (aw_pop_data)
  );

  assign m_axi_arvalid = ar_pop_valid;
  assign m_axi_arid = ar_pop_data.id;
  assign m_axi_araddr = ar_pop_data.addr;
  assign m_axi_arlen = ar_pop_data.len;
  assign m_axi_arsize = AXI_SIZE_32B;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arcache = AXI_CACHE_MODIFIABLE;
  assign m_axi_arprot = '0;

  assign m_axi_awvalid = aw_pop_valid;
  assign m_axi_awid = aw_pop_data.id;
  assign m_axi_awaddr = aw_pop_data.addr;
  assign m_axi_awlen = aw_pop_data.len;
  assign m_axi_awsize = AXI_SIZE_32B;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = AXI_CACHE_MODIFIABLE;
  assign m_axi_awprot = '0;

  // write data in address order
  // The client number is queued when the write address is granted, before the
  // slave takes it, because a slave may wait for write data before it accepts
  // the address.
  pnf_dmover_fifo #(
    .WIDTH(CLIENT_W),
    .DEPTH(HMEM_MAX_OUTSTANDING)
  ) u_wq (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(addr_grant_valid && grant_write),
    .push_ready(wq_push_ready),
    .push_data (grant_client),
    .pop_valid (wq_pop_valid),
    .pop_ready (wq_pop_ready),
    .pop_data  (wq_head)
  );

  always_comb begin
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      hmem_client_w_ready[c] = wq_pop_valid && (wq_head == CLIENT_W'(c)) && wout_push_ready;
    end
  end

  assign wout_push_valid = wq_pop_valid && client_hmem_w_valid[wq_head];
  assign wout_push_data = '{
    data: client_hmem_w[wq_head].data,
    strb: client_hmem_w[wq_head].strb,
    last: client_hmem_w[wq_head].last
  };
  assign wq_pop_ready = wout_push_valid && wout_push_ready && wout_push_data.last;

  pnf_dmover_fifo #(
    .WIDTH($bits(wdata_beat_t)),
    .DEPTH(WOUT_DEPTH)
  ) u_wout (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(wout_push_valid),
    .push_ready(wout_push_ready),
    .push_data (wout_push_data),
    .pop_valid (wout_pop_valid),
    .pop_ready (m_axi_wready),
    .pop_data  (wout_pop_data)
  );

  assign m_axi_wvalid = wout_pop_valid;
  assign m_axi_wdata = wout_pop_data.data;
  assign m_axi_wstrb = wout_pop_data.strb;
  assign m_axi_wlast = wout_pop_data.last;

  // read data by id
  // The ready comes from flops only, so a beat is taken before its id is known.
  // A beat whose client buffer is full waits in the spill register, and the R
  // channel stops only while the spill is held. A stalled client therefore
  // blocks the other one only once the slave sends it another beat.
  assign r_client = m_axi_rid[AXI_ID_W-1 -: CLIENT_W];
  assign spill_drain = spill_valid_q && rbuf_push_ready[spill_client_q];
  assign m_axi_rready = open_q && (!spill_valid_q || spill_drain);
  assign r_take = m_axi_rvalid && m_axi_rready;
  assign r_direct = r_take && rbuf_push_ready[r_client] &&
                    !(spill_drain && (spill_client_q == r_client));
  assign spill_load = r_take && !r_direct;

  assign r_beat = '{
    data: m_axi_rdata,
    last: m_axi_rlast,
    resp: m_axi_rresp,
    id: m_axi_rid[HMEM_ID_W-1:0]
  };

  // the spill goes ahead of a new beat of the same client
  always_comb begin
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      rbuf_push_valid[c] = (spill_drain && (spill_client_q == CLIENT_W'(c))) ||
                           (r_direct && (r_client == CLIENT_W'(c)));
      rbuf_push_data[c] = (spill_valid_q && (spill_client_q == CLIENT_W'(c))) ? spill_beat_q :
                          r_beat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_valid_q <= 1'b0;
      spill_client_q <= '0;
    end else if (spill_load) begin
      spill_valid_q <= 1'b1;
      spill_client_q <= r_client;
    end else if (spill_drain) begin
      spill_valid_q <= 1'b0;
    end
  end

  // spill data, not reset
  always_ff @(posedge clk) begin
    if (spill_load) begin
      spill_beat_q <= r_beat;
    end
  end

  // write responses
  // A client never has more responses waiting than slots, and its buffer holds
  // every slot it can take, so bready needs no look at the id.
  assign b_client = m_axi_bid[AXI_ID_W-1 -: CLIENT_W];
  assign m_axi_bready = open_q;

  assign b_beat = '{
    resp: m_axi_bresp,
    id: m_axi_bid[HMEM_ID_W-1:0]
  };

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client
    pnf_dmover_fifo #(
      .WIDTH($bits(pnf_hmem_rdata_t)),
      .DEPTH(RBUF_DEPTH)
    ) u_rbuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rbuf_push_valid[c]),
      .push_ready(rbuf_push_ready[c]),
      .push_data (rbuf_push_data[c]),
      .pop_valid (hmem_client_r_valid[c]),
      .pop_ready (client_hmem_r_ready[c]),
      .pop_data  (hmem_client_r[c])
    );

    pnf_dmover_fifo #(
      .WIDTH($bits(pnf_hmem_wresp_t)),
      .DEPTH(BBUF_DEPTH)
    ) u_bbuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(m_axi_bvalid && m_axi_bready && (b_client == CLIENT_W'(c))),
      .push_ready(bbuf_push_ready[c]),
      .push_data (b_beat),
      .pop_valid (hmem_client_b_valid[c]),
      .pop_ready (client_hmem_b_ready[c]),
      .pop_data  (hmem_client_b[c])
    );

    assign r_slot_free[c] = hmem_client_r_valid[c] && client_hmem_r_ready[c] && hmem_client_r[c].last;
    assign b_slot_free[c] = hmem_client_b_valid[c] && client_hmem_b_ready[c];
  end

  // slot counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_used_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        slots_used_q[c] <= slots_used_q[c] + SLOT_CNT_W'(slot_take[c])
                           - SLOT_CNT_W'(r_slot_free[c]) - SLOT_CNT_W'(b_slot_free[c]);
      end
    end
  end

endmodule
