module pnf_ldpc_job_mon
  import pnf_pkg::*;
  import pnf_ldpc_job_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH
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
  input logic [NUM_CH-1:0][WORD_BITS-1:0] pbuf_rdata
);

  typedef struct {
    bit                  buf_id;
    bit [BUF_ADDR_W-1:0] addr;
  } pending_read_t;

  longint unsigned cycle = 0;
  pnf_ldpc_job_record open_jobs [int unsigned];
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
    end else begin
      cycle <= cycle + 1;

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
          if (record.word_read != '1) record.problem = $sformatf("words read %09h, not the whole slot", record.word_read);
          open_jobs.delete(key);
          pnf_ldpc_jobs::write(record);
        end
      end

      if (job_valid && job_ready) begin
        automatic int unsigned key = key_of(job.ch, job.buf_id, job.slot);
        automatic pnf_ldpc_job_record record = new();
        if (open_jobs.exists(key)) begin
          pnf_ldpc_jobs::error($sformatf("[%0d] job for ch %0d buffer %0d slot %0d while one is open on it", cycle,
                                         job.ch, job.buf_id, job.slot));
        end
        record.number = pnf_ldpc_jobs::taken++;
        record.job = job;
        record.taken_cycle = cycle;
        record.word_read = '0;
        record.reads = 0;
        record.problem = "";
        open_jobs[key] = record;
      end
    end
  end

endmodule
