package pnf_host_mem_pkg;

  localparam int unsigned HOST_WORD_BITS = 256;
  localparam int unsigned HOST_WORD_BYTES = HOST_WORD_BITS / 8;

  typedef bit [HOST_WORD_BITS-1:0] host_word_t;

  class pnf_host_mem;

    // sparse storage, one entry per 32-byte word
    host_word_t words[longint unsigned];
    host_word_t fill_word;

    // percent of cycles each ready or valid is withheld
    int unsigned aw_stall_pct;
    int unsigned w_stall_pct;
    int unsigned b_stall_pct;
    int unsigned ar_stall_pct;
    int unsigned r_stall_pct;

    // response latency in clocks, from the last write beat or the read address
    int unsigned latency_min;
    int unsigned latency_max;

    // responses of different ids may pass each other
    bit reorder;

    // error responses: address ranges, and a random percentage of bursts
    longint unsigned error_low[$];
    longint unsigned error_high[$];
    int unsigned error_pct;

    // time of the write response covering each watched address
    longint unsigned watch_time[longint unsigned];

    // statistics
    longint unsigned read_bursts;
    longint unsigned write_bursts;
    longint unsigned read_beats;
    longint unsigned write_beats;
    longint unsigned error_bursts;
    int unsigned protocol_errors;

    function new();
      fill_word = '0;
      quiet();
      reorder = 1'b0;
      error_pct = 0;
      read_bursts = 0;
      write_bursts = 0;
      read_beats = 0;
      write_beats = 0;
      error_bursts = 0;
      protocol_errors = 0;
    endfunction

    function void quiet();
      aw_stall_pct = 0;
      w_stall_pct = 0;
      b_stall_pct = 0;
      ar_stall_pct = 0;
      r_stall_pct = 0;
      latency_min = 2;
      latency_max = 2;
    endfunction

    function void backpressure(int unsigned pct, int unsigned lat_min, int unsigned lat_max);
      aw_stall_pct = pct;
      w_stall_pct = pct;
      b_stall_pct = pct;
      ar_stall_pct = pct;
      r_stall_pct = pct;
      latency_min = lat_min;
      latency_max = lat_max;
    endfunction

    function void clear();
      words.delete();
      error_low.delete();
      error_high.delete();
      error_pct = 0;
    endfunction

    function void add_error_range(longint unsigned low, longint unsigned high);
      error_low.push_back(low);
      error_high.push_back(high);
    endfunction

    function bit in_error_range(longint unsigned first, longint unsigned last);
      foreach (error_low[i]) begin
        if (first <= error_high[i] && last >= error_low[i]) return 1'b1;
      end
      return 1'b0;
    endfunction

    function host_word_t read_word(longint unsigned addr);
      longint unsigned index = addr >> 5;
      if (words.exists(index)) return words[index];
      return fill_word;
    endfunction

    function void write_word(longint unsigned addr, host_word_t data, bit [HOST_WORD_BYTES-1:0] strb);
      longint unsigned index = addr >> 5;
      host_word_t old = read_word(addr);
      for (int b = 0; b < HOST_WORD_BYTES; b++) begin
        if (strb[b]) old[8*b+:8] = data[8*b+:8];
      end
      words[index] = old;
    endfunction

    function byte unsigned read_byte(longint unsigned addr);
      host_word_t word = read_word(addr);
      return word[8*(addr[4:0])+:8];
    endfunction

    function void write_byte(longint unsigned addr, byte unsigned value);
      host_word_t data = '0;
      bit [HOST_WORD_BYTES-1:0] strb = '0;
      data[8*(addr[4:0])+:8] = value;
      strb[addr[4:0]] = 1'b1;
      write_word(addr, data, strb);
    endfunction

    function bit [31:0] read_dword(longint unsigned addr);
      bit [31:0] value;
      for (int b = 0; b < 4; b++) value[8*b+:8] = read_byte(addr + b);
      return value;
    endfunction

    function void write_dword(longint unsigned addr, bit [31:0] value);
      for (int b = 0; b < 4; b++) write_byte(addr + b, value[8*b+:8]);
    endfunction

    function bit [63:0] read_qword(longint unsigned addr);
      return {read_dword(addr + 4), read_dword(addr)};
    endfunction

    function void write_qword(longint unsigned addr, bit [63:0] value);
      write_dword(addr, value[31:0]);
      write_dword(addr + 4, value[63:32]);
    endfunction

    function void write_block(longint unsigned addr, const ref byte unsigned data[]);
      foreach (data[i]) write_byte(addr + i, data[i]);
    endfunction

    function void read_block(longint unsigned addr, int unsigned length, ref byte unsigned data[]);
      data = new[length];
      foreach (data[i]) data[i] = read_byte(addr + i);
    endfunction

    function void fill_block(longint unsigned addr, int unsigned length, byte unsigned value);
      for (int unsigned i = 0; i < length; i++) write_byte(addr + i, value);
    endfunction

  endclass

  pnf_host_mem host_mem = new();

endpackage
