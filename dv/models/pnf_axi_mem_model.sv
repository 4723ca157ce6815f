module pnf_axi_mem_model
  import pnf_host_mem_pkg::*;
#(
  parameter int unsigned ID_W = 6,
  parameter int unsigned ADDR_W = 64,
  parameter int unsigned LEN_W = 8,
  parameter int unsigned MAX_OUTSTANDING = 32
) (
  input  logic                       clk,
  input  logic                       rst_n,

  input  logic                       awvalid,
  output logic                       awready,
  input  logic [ID_W-1:0]            awid,
  input  logic [ADDR_W-1:0]          awaddr,
  input  logic [LEN_W-1:0]           awlen,
  input  logic [2:0]                 awsize,
  input  logic [1:0]                 awburst,
  input  logic                       wvalid,
  output logic                       wready,
  input  logic [HOST_WORD_BITS-1:0]  wdata,
  input  logic [HOST_WORD_BYTES-1:0] wstrb,
  input  logic                       wlast,
  output logic                       bvalid,
  input  logic                       bready,
  output logic [ID_W-1:0]            bid,
  output logic [1:0]                 bresp,

  input  logic                       arvalid,
  output logic                       arready,
  input  logic [ID_W-1:0]            arid,
  input  logic [ADDR_W-1:0]          araddr,
  input  logic [LEN_W-1:0]           arlen,
  input  logic [2:0]                 arsize,
  input  logic [1:0]                 arburst,
  output logic                       rvalid,
  input  logic                       rready,
  output logic [ID_W-1:0]            rid,
  output logic [HOST_WORD_BITS-1:0]  rdata,
  output logic [1:0]                 rresp,
  output logic                       rlast
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_WORD = 3'd5;

  typedef struct {
    bit [ID_W-1:0]      id;
    longint unsigned    addr;
    int unsigned        beats;
    int unsigned        done;
    bit                 error;
    longint unsigned    due;
    host_word_t         data[$];
    bit [HOST_WORD_BYTES-1:0] strb[$];
  } burst_t;

  burst_t read_queue[$];
  burst_t write_queue[$];
  burst_t resp_queue[$];
  host_word_t early_data[$];
  bit [HOST_WORD_BYTES-1:0] early_strb[$];
  bit early_last[$];

  longint unsigned cycle;
  int unsigned read_latency = 0;
  int unsigned write_latency = 0;
  bit read_active;
  burst_t read_burst;
  bit write_resp_active;
  burst_t write_resp;

  // bursts from the address handshake to the last read beat or the write response
  int unsigned outstanding_reads;
  int unsigned outstanding_writes;
  int unsigned peak_total;
  int unsigned peak_reads;
  int unsigned peak_writes;
  bit over_limit;

  function automatic bit stall(int unsigned pct);
    return pct != 0 && ($urandom_range(99) < pct);
  endfunction

  // A fixed latency per direction replaces the random one of host_mem while it is not zero. The
  // setting survives a reset of the model.
  function automatic void set_latency(int unsigned read_clocks, int unsigned write_clocks);
    read_latency = read_clocks;
    write_latency = write_clocks;
  endfunction

  function automatic void clear_peaks();
    peak_total = outstanding_reads + outstanding_writes;
    peak_reads = outstanding_reads;
    peak_writes = outstanding_writes;
  endfunction

  function automatic void count_outstanding();
    int unsigned total = outstanding_reads + outstanding_writes;
    if (total > peak_total) peak_total = total;
    if (outstanding_reads > peak_reads) peak_reads = outstanding_reads;
    if (outstanding_writes > peak_writes) peak_writes = outstanding_writes;
    if (total > MAX_OUTSTANDING && !over_limit) begin
      host_mem.protocol_errors++;
      $display("ERROR: axi %0d bursts outstanding (%0d reads, %0d writes), above the limit of %0d", total,
               outstanding_reads, outstanding_writes, MAX_OUTSTANDING);
    end
    over_limit = total > MAX_OUTSTANDING;
  endfunction

  function automatic longint unsigned due_time(bit is_read);
    int unsigned span;
    int unsigned fixed = is_read ? read_latency : write_latency;
    if (fixed != 0) return cycle + fixed;
    span = host_mem.latency_max > host_mem.latency_min ? host_mem.latency_max - host_mem.latency_min : 0;
    return cycle + host_mem.latency_min + $urandom_range(span);
  endfunction

  function automatic void check_burst(string kind, longint unsigned addr, int unsigned beats,
                                      logic [2:0] size, logic [1:0] burst);
    longint unsigned last = addr + beats * HOST_WORD_BYTES - 1;
    if (size != SIZE_WORD || burst != BURST_INCR || addr[4:0] != 0 || (addr >> 12) != (last >> 12)) begin
      host_mem.protocol_errors++;
      $display("ERROR: axi %s burst addr %h beats %0d size %0d type %0d breaks the memory rules",
               kind, addr, beats, size, burst);
    end
  endfunction

  function automatic bit burst_error(longint unsigned addr, int unsigned beats);
    if (host_mem.in_error_range(addr, addr + beats * HOST_WORD_BYTES - 1)) return 1'b1;
    return host_mem.error_pct != 0 && ($urandom_range(99) < host_mem.error_pct);
  endfunction

  // pick the oldest due entry, or with reordering any due entry that is the oldest of its id
  function automatic int pick(ref burst_t queue[$]);
    int candidates[$];
    bit seen[bit [ID_W-1:0]];
    foreach (queue[i]) begin
      if (!seen.exists(queue[i].id)) begin
        seen[queue[i].id] = 1'b1;
        if (queue[i].due <= cycle) begin
          if (!host_mem.reorder) return (i == 0) ? 0 : -1;
          candidates.push_back(i);
        end
      end
      if (!host_mem.reorder) return -1;
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  function automatic void absorb_write_beats();
    while (early_data.size() != 0) begin
      int target = -1;
      foreach (write_queue[i]) begin
        if (write_queue[i].data.size() < write_queue[i].beats) begin
          target = i;
          break;
        end
      end
      if (target < 0) break;
      write_queue[target].data.push_back(early_data.pop_front());
      write_queue[target].strb.push_back(early_strb.pop_front());
      if (early_last.pop_front() != (write_queue[target].data.size() == write_queue[target].beats)) begin
        host_mem.protocol_errors++;
        $display("ERROR: axi wlast does not match awlen for burst at %h", write_queue[target].addr);
      end
      if (write_queue[target].data.size() == write_queue[target].beats) begin
        write_queue[target].due = due_time(1'b0);
      end
    end
    while (write_queue.size() != 0 && write_queue[0].data.size() == write_queue[0].beats) begin
      resp_queue.push_back(write_queue.pop_front());
    end
  endfunction

  // writes become visible when their response is sent
  function automatic void commit(burst_t burst);
    if (burst.error) return;
    for (int unsigned beat = 0; beat < burst.beats; beat++) begin
      longint unsigned addr = burst.addr + beat * HOST_WORD_BYTES;
      host_mem.write_word(addr, burst.data[beat], burst.strb[beat]);
      if (host_mem.watch_time.exists(addr)) host_mem.watch_time[addr] = cycle;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_queue.delete();
      write_queue.delete();
      resp_queue.delete();
      early_data.delete();
      early_strb.delete();
      early_last.delete();
      read_active = 1'b0;
      write_resp_active = 1'b0;
      cycle = 0;
      outstanding_reads = 0;
      outstanding_writes = 0;
      over_limit = 1'b0;
      clear_peaks();
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= RESP_OKAY;
      rvalid <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= RESP_OKAY;
      rlast <= 1'b0;
    end else begin
      cycle++;

      // read address
      if (arvalid && arready) begin
        burst_t burst;
        burst.id = arid;
        burst.addr = araddr;
        burst.beats = int'(arlen) + 1;
        burst.done = 0;
        burst.due = due_time(1'b1);
        check_burst("read", araddr, burst.beats, arsize, arburst);
        burst.error = burst_error(araddr, burst.beats);
        if (burst.error) host_mem.error_bursts++;
        host_mem.read_bursts++;
        outstanding_reads++;
        read_queue.push_back(burst);
      end

      // write address and data
      if (awvalid && awready) begin
        burst_t burst;
        burst.id = awid;
        burst.addr = awaddr;
        burst.beats = int'(awlen) + 1;
        burst.done = 0;
        burst.due = 0;
        check_burst("write", awaddr, burst.beats, awsize, awburst);
        burst.error = burst_error(awaddr, burst.beats);
        if (burst.error) host_mem.error_bursts++;
        host_mem.write_bursts++;
        outstanding_writes++;
        write_queue.push_back(burst);
      end
      if (wvalid && wready) begin
        early_data.push_back(wdata);
        early_strb.push_back(wstrb);
        early_last.push_back(wlast);
        host_mem.write_beats++;
      end
      absorb_write_beats();

      // write response
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        write_resp_active = 1'b0;
        outstanding_writes--;
      end
      if (!write_resp_active) begin
        int index;
        index = pick(resp_queue);
        if (index >= 0) begin
          write_resp = resp_queue[index];
          resp_queue.delete(index);
          write_resp_active = 1'b1;
          commit(write_resp);
        end
      end
      if (write_resp_active && !(bvalid && !bready) && !stall(host_mem.b_stall_pct)) begin
        bvalid <= 1'b1;
        bid <= write_resp.id;
        bresp <= write_resp.error ? RESP_SLVERR : RESP_OKAY;
      end

      // read data
      if (rvalid && rready) begin
        rvalid <= 1'b0;
        host_mem.read_beats++;
        read_burst.done++;
        if (read_burst.done == read_burst.beats) begin
          read_active = 1'b0;
          outstanding_reads--;
        end
      end
      count_outstanding();
      if (!read_active) begin
        int index;
        index = pick(read_queue);
        if (index >= 0) begin
          read_burst = read_queue[index];
          read_queue.delete(index);
          read_active = 1'b1;
        end
      end
      if (read_active && !(rvalid && !rready) && !stall(host_mem.r_stall_pct)) begin
        rvalid <= 1'b1;
        rid <= read_burst.id;
        rdata <= host_mem.read_word(read_burst.addr + read_burst.done * HOST_WORD_BYTES);
        rresp <= read_burst.error ? RESP_SLVERR : RESP_OKAY;
        rlast <= (read_burst.done + 1 == read_burst.beats);
      end

      // readies, never dependent on the valids
      awready <= !stall(host_mem.aw_stall_pct) && write_queue.size() < 64;
      wready <= !stall(host_mem.w_stall_pct) && early_data.size() < 512;
      arready <= !stall(host_mem.ar_stall_pct) && read_queue.size() < 64;
    end
  end

endmodule
