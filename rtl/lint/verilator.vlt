`verilator_config

// the package serves both builds, so each build leaves some of its constants unused
lint_off -rule UNUSEDPARAM -file "*pnf_pkg.sv"

// the LDPC encoder reads the base matrix and the decoder the layer schedule, so neither uses every
// constant of the code
lint_off -rule UNUSEDPARAM -file "*pnf_ldpc_code_pkg.sv"

// the decoder's package is read by every build, and a build without LDPC decoders uses none of it
lint_off -rule UNUSEDPARAM -file "*pnf_ldpc_dec_pkg.sv"

// In the four-channel stream build the channel, buffer and LUN indices keep the
// widths of the eight-channel maximum, so their top bit is always 0 there.
lint_off -rule WIDTHTRUNC -file "*rtl/dmover/pnf_dmover*.sv" -match "*requires * bit index, not * bits*"
lint_off -rule WIDTHTRUNC -file "*rtl/bch/pnf_bch_enc_pool.sv" -match "*requires 2 bit index, not 3 bits*"
lint_off -rule WIDTHTRUNC -file "*rtl/chan/pnf_seq.sv" -match "*requires 3 bit index, not 4 bits*"
lint_off -rule WIDTHEXPAND -file "*rtl/chan/pnf_seq.sv" -match "*'*_idx' generates 4 bits*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dmover/pnf_dmover.sv" -match "*'desc_buf_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dmover/pnf_dmover.sv" -match "*'b_buf'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dmover/pnf_dmover.sv" -match "*'ram_rbuf_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dmover/pnf_dmover_rd.sv" -match "*'head_ch'*"

// the write response buffers of the AXI master cannot fill, so only its bound checker reads their ready
lint_off -rule UNUSEDSIGNAL -file "*rtl/dmover/pnf_axi_master.sv" -match "*'bbuf_push_ready'*"

// the ring build has no stream interface to read the stream address fields
lint_off -rule UNUSEDPARAM -file "*pnf_dmover_pkg.sv" -match "*'STREAM_*"

// the scheduler's tag count is a parameter that defaults to the package constant of the same name
lint_off -rule VARHIDDEN -file "*rtl/sched/pnf_sched*.sv" -match "*'NUM_TAGS'*"
