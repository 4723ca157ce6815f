module pnf_ldpc_job_mon
  import pnf_pkg::*;
  import pnf_ldpc_job_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_DECODERS = RING_NUM_DEC
) (
  input logic                             clk,
  input logic                             rst_n,
  input logic                             job_valid,
  input logic                             job_ready,
  input pnf_ldpc_job_t                    job,
  input logic                             result_valid,
  input logic                             result_ready,
  input pnf_ldpc_result_t                 result,
  input logic             [NUM_CH-1:0]    pbuf_valid,
  input logic             [NUM_CH-1:0]    pbuf_ready,
  input pnf_pbuf_req_t    [NUM_CH-1:0]    pbuf_req,
  input logic             [NUM_CH-1:0]    pbuf_rvalid,
  input logic [NUM_CH-1:0][WORD_BITS-1:0] pbuf_rdata,

  // soft decode jobs from the store and their input, quiet where a pool has no soft ports
  input logic                                   soft_job_valid  = 1'b0,
  input logic                                   soft_job_ready  = 1'b0,
  input pnf_ldpc_job_t                          soft_job        = '0,
  input logic          [NUM_DECODERS-1:0]       load_valid      = '0,
  input logic          [NUM_DECODERS-1:0]       load_ready      = '0,
  input logic          [NUM_DECODERS-1:0][SLOT_W-1:0] load_slot = '0,
  input logic          [NUM_DECODERS-1:0]       soft_word_valid = '0,
  input logic          [WORD_BITS-1:0]          soft_word       = '0
);

  typedef struct {
    bit                  buf_id;
    bit [BUF_ADDR_W-1:0] addr;
  } pending_read_t;

  longint unsigned cycle = 0;
  pnf_ldpc_job_record open_jobs [int unsigned];
  pnf_ldpc_job_record loading [NUM_DECODERS];
  pending_read_t pending [NUM_CH][$];

  function automatic int unsigned key_of(int unsigned ch, bit buf_id, int unsigned slot);
    return (ch << 5) | (int'(buf_id) << 4) | slot;
  endfunction

  function automatic pnf_ldpc_job_record find(int unsigned ch, bit buf_id, int unsigned word_addr, string what);
    int unsigned key = key_of(ch, buf_id, word_addr / WORDS_PER_SLOT);
    if (word_addr >= BUF_WORDS) begin
      pnf_ldpc_jobs::error($sformatf("[%0d] %s of ch %0d buffer %0d word %0d, past the buffer", cycle, what, ch,
                                     buf_id, word_addr));
      return null;
    end
    if (!open_jobs.exists(key)) begin
      pnf_ldpc_jobs::error($sformatf("[%0d] %s of ch %0d buffer %0d word %0d with no job open on its slot", cycle,
                                     what, ch, buf_id, word_addr));
      return null;
    end
    return open_jobs[key];
  endfunction

  initial pnf_ldpc_jobs::bound = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_jobs.delete();
      foreach (pending[ch]) pending[ch].delete();
      foreach (loading[d]) loading[d] = null;
    end else begin
      cycle <= cycle + 1;

      // soft input words, then the loads that start in this clock
      for (int d = 0; d < NUM_DECODERS; d++) begin
        if (soft_word_valid[d]) begin
          if (loading[d] == null) begin
            pnf_ldpc_jobs::error($sformatf("[%0d] soft input word to decoder %0d with no load open", cycle, d));
          end else begin
            if (loading[d].soft_loaded < SOFT_WORDS_PER_SLOT) begin
              loading[d].soft_words[loading[d].soft_loaded] = soft_word;
            end
            loading[d].soft_loaded++;
            if (loading[d].soft_loaded == SOFT_WORDS_PER_SLOT) loading[d] = null;
          end
        end
        if (load_valid[d] && load_ready[d]) begin
          automatic pnf_ldpc_job_record record = null;
          automatic int found = 0;
          if (loading[d] != null) begin
            pnf_ldpc_jobs::error($sformatf("[%0d] decoder %0d starts a soft load after %0d of its last load's words",
                                           cycle, d, loading[d].soft_loaded));
          end
          foreach (open_jobs[key]) begin
            if (open_jobs[key].job.kind == LDPC_SOFT && open_jobs[key].job.slot == load_slot[d]
                && open_jobs[key].soft_decoder < 0) begin
              record = open_jobs[key];
              found++;
            end
          end
          if (found != 1) begin
            pnf_ldpc_jobs::error($sformatf("[%0d] decoder %0d loads slot %0d with %0d soft jobs waiting on it", cycle,
                                           d, load_slot[d], found));
            loading[d] = null;
          end else begin
            record.soft_decoder = d;
            loading[d] = record;
          end
        end
      end

      // read data of earlier reads, then this clock's requests
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (pbuf_rvalid[ch]) begin
          if (pending[ch].size() == 0) begin
            pnf_ldpc_jobs::error($sformatf("[%0d] read data on ch %0d with no read outstanding", cycle, ch));
          end else begin
            automatic pending_read_t read = pending[ch].pop_front();
            automatic pnf_ldpc_job_record record = find(ch, read.buf_id, read.addr, "read data");
            if (record != null) begin
              automatic int unsigned word = read.addr % WORDS_PER_SLOT;
              if (record.word_read[word]) record.problem = $sformatf("word %0d read twice", word);
              record.words[word] = pbuf_rdata[ch];
              record.word_read[word] = 1'b1;
              record.reads++;
            end
          end
        end
        if (pbuf_valid[ch] && pbuf_ready[ch]) begin
          if (pbuf_req[ch].we) begin
            automatic pnf_ldpc_job_record record = find(ch, pbuf_req[ch].buf_id, pbuf_req[ch].addr, "write");
            if (record != null) begin
              record.write_word.push_back(pbuf_req[ch].addr % WORDS_PER_SLOT);
              record.write_data.push_back(pbuf_req[ch].wdata);
            end
          end else begin
            automatic pending_read_t read;
            read.buf_id = pbuf_req[ch].buf_id;
            read.addr = pbuf_req[ch].addr;
            pending[ch].push_back(read);
          end
        end
      end

      if (result_valid && result_ready) begin
        automatic int unsigned key = key_of(result.ch, result.buf_id, result.slot);
        if (!open_jobs.exists(key)) begin
          pnf_ldpc_jobs::error($sformatf("[%0d] result for ch %0d buffer %0d slot %0d with no job open", cycle,
                                         result.ch, result.buf_id, result.slot));
        end else begin
          automatic pnf_ldpc_job_record record = open_jobs[key];
          record.result = result;
          record.done_cycle = cycle;
          if (result.kind != record.job.kind) record.problem = "result kind differs from the job's";
          if (record.job.kind == LDPC_SOFT) begin
            if (record.soft_loaded != SOFT_WORDS_PER_SLOT) begin
              record.problem = $sformatf("%0d soft input words, not %0d", record.soft_loaded, SOFT_WORDS_PER_SLOT);
            end
            if (record.reads != 0) record.problem = $sformatf("%0d page-buffer reads", record.reads);
          end else if (record.word_read != '1) begin
            record.problem = $sformatf("words read %09h, not the whole slot", record.word_read);
          end
          open_jobs.delete(key);
          pnf_ldpc_jobs::write(record);
        end
      end

      if (job_valid && job_ready) open_job(job, "job");
      if (soft_job_valid && soft_job_ready) begin
        if (soft_job.kind != LDPC_SOFT) begin
          pnf_ldpc_jobs::error($sformatf("[%0d] job of kind %0d from the soft store", cycle, soft_job.kind));
        end
        open_job(soft_job, "soft job");
      end
    end
  end

  function automatic void open_job(pnf_ldpc_job_t taken_job, string what);
    automatic int unsigned key = key_of(taken_job.ch, taken_job.buf_id, taken_job.slot);
    automatic pnf_ldpc_job_record record = new();
    if (open_jobs.exists(key)) begin
      pnf_ldpc_jobs::error($sformatf("[%0d] %s for ch %0d buffer %0d slot %0d while one is open on it", cycle, what,
                                     taken_job.ch, taken_job.buf_id, taken_job.slot));
    end
    record.number = pnf_ldpc_jobs::taken++;
    record.job = taken_job;
    record.taken_cycle = cycle;
    record.word_read = '0;
    record.reads = 0;
    record.soft_loaded = 0;
    record.problem = "";
    open_jobs[key] = record;
  endfunction

endmodule
