module pnf_sched_pick
  import pnf_pkg::*;
  import pnf_sched_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_TAGS = pnf_pkg::NUM_TAGS,
  localparam int unsigned NUM_LUNS = NUM_CH * LUNS_PER_CH,
  localparam int unsigned LUN_IDX_W = $clog2(NUM_LUNS)
) (
  input  logic clk,
  input  logic rst_n,

  // registered requests of every LUN and the channels that can take a pick
  input  logic              [NUM_LUNS-1:0] pick_request,
  input  pnf_sched_action_e [NUM_LUNS-1:0] pick_action,
  input  logic              [NUM_CH-1:0]   ch_ready,

  // commit register, whose writes land in this clock
  input  logic                    commit_valid_q,
  input  logic [LUN_IDX_W-1:0]    commit_lun_q,
  input  pnf_sched_action_e       commit_action_q,
  input  logic [TAG_W-1:0]        commit_tag_q,

  // lun cam of the table
  output logic                query_valid,
  output logic [GLUN_W-1:0]   query_lun,
  output logic [3:0]          query_groups,
  output logic [TAG_W-1:0]    query_pointer,
  input  logic [NUM_TAGS-1:0] query_match,
  input  logic [NUM_TAGS-1:0] query_upper,
  input  logic [1:0][NUM_TAGS-1:0] query_pair,

  // payload memory read, and the partner memory read for each plane
  output logic             payload_re,
  output logic [TAG_W-1:0] payload_raddr,
  output logic [1:0]       partner_re,
  output logic [1:0][TAG_W-1:0] partner_raddr,

  // static fields of the found entry
  input  pnf_opclass_e [NUM_TAGS-1:0]       entry_class,
  input  logic [NUM_TAGS-1:0][BLOCK_W-1:0]  entry_block,

  // copy stage and last stage
  output logic                 p2_valid_q,
  output logic [LUN_IDX_W-1:0] p2_lun_q,
  output logic                 p3_valid_q,
  output logic [LUN_IDX_W-1:0] p3_lun_q,
  output pnf_sched_action_e    p3_action_q,
  output logic [TAG_W-1:0]     p3_tag_q,
  output pnf_opclass_e         p3_class_q,
  output logic [BLOCK_W-1:0]   p3_block_q,
  output logic [1:0]           p3_pair_found_q,
  output logic [1:0][TAG_W-1:0] p3_pair_tag_q
);

  localparam int unsigned CH_IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam int unsigned CH_SHIFT = $clog2(LUNS_PER_CH);

  // the zero bit keeps the shift inside its operand when there is one channel
  function automatic logic [CH_IDX_W-1:0] channel_of(input logic [LUN_IDX_W-1:0] lun);
    return CH_IDX_W'({1'b0, lun} >> CH_SHIFT);
  endfunction

  logic [NUM_CH-1:0]    ch_in_flight;
  logic                 p1_valid_q;
  logic [LUN_IDX_W-1:0] p1_lun_q;
  pnf_sched_action_e    p1_action_q;
  pnf_sched_action_e    p2_action_q;

  // at most one pick per channel in flight, counting a commit whose writes have not landed
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      ch_in_flight[c] = (p1_valid_q && (channel_of(p1_lun_q) == CH_IDX_W'(c))) ||
        (p2_valid_q && (channel_of(p2_lun_q) == CH_IDX_W'(c))) ||
        (p3_valid_q && (channel_of(p3_lun_q) == CH_IDX_W'(c))) ||
        (commit_valid_q && (channel_of(commit_lun_q) == CH_IDX_W'(c)));
    end
  end

  // stage 0: round robin inside each channel, then over channels
  logic [NUM_CH-1:0]                  ch_request;
  logic [NUM_CH-1:0][CLUN_W-1:0]      ch_grant;
  logic                               grant_valid;
  logic [CH_IDX_W-1:0]                grant_ch;
  logic [LUN_IDX_W-1:0]               grant_lun;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch_rr
    logic [LUNS_PER_CH-1:0] request;

    assign request = pick_request[c * LUNS_PER_CH +: LUNS_PER_CH]
                   & {LUNS_PER_CH{ch_ready[c] & ~ch_in_flight[c]}};

    pnf_sched_rr #(
      .WIDTH(LUNS_PER_CH)
    ) u_lun_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (grant_valid && (grant_ch == CH_IDX_W'(c))),
      .grant_valid(ch_request[c]),
      .grant_index(ch_grant[c])
    );
  end

  pnf_sched_rr #(
    .WIDTH(NUM_CH)
  ) u_ch_rr (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (ch_request),
    .advance    (1'b1),
    .grant_valid(grant_valid),
    .grant_index(grant_ch)
  );

  assign grant_lun = LUN_IDX_W'({grant_ch, ch_grant[grant_ch]});

  // stage 1: lun cam in the table
  assign query_valid = p1_valid_q;
  assign query_lun = GLUN_W'(p1_lun_q);

  always_comb begin
    query_groups = '0;
    unique case (p1_action_q)
      ACT_READ, ACT_SUSPEND: query_groups[GRP_READ] = 1'b1;
      ACT_STAGE: query_groups[GRP_PROGRAM] = 1'b1;
      ACT_OTHER: query_groups[GRP_OTHER] = 1'b1;
      ACT_RESET: query_groups[GRP_RESET] = 1'b1;
      default: query_groups = '1;
    endcase
  end

  // rotation pointers, one per LUN and rotated group
  // The search of a group starts at the tag after its last pick, so a waiting
  // head is passed over by at most one pick of every other tag.
  localparam int unsigned NUM_ROTATED = 3;

  function automatic logic [1:0] rotation_of(input pnf_sched_action_e action);
    unique case (action)
      ACT_READ, ACT_SUSPEND: return 2'd0;
      ACT_STAGE: return 2'd1;
      ACT_OTHER: return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  logic [NUM_LUNS-1:0][NUM_ROTATED-1:0][TAG_W-1:0] pointer_q;
  logic [1:0]                                      p1_rotation;
  logic [1:0]                                      commit_rotation;

  assign p1_rotation = rotation_of(p1_action_q);
  assign commit_rotation = rotation_of(commit_action_q);
  assign query_pointer = (p1_rotation == 2'd3) ? '0 : pointer_q[p1_lun_q][p1_rotation];

  for (genvar l = 0; l < NUM_LUNS; l++) begin : g_pointer
    for (genvar g = 0; g < NUM_ROTATED; g++) begin : g_group
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pointer_q[l][g] <= '0;
        end else if (commit_valid_q && (commit_lun_q == LUN_IDX_W'(l)) && (commit_rotation == 2'(g))) begin
          pointer_q[l][g] <= (commit_tag_q == TAG_W'(NUM_TAGS - 1)) ? '0 : commit_tag_q + TAG_W'(1);
        end
      end
    end
  end

  // stage 2: rotating priority encode, payload read
  logic             match_found;
  logic             upper_found;
  logic [TAG_W-1:0] match_tag;
  logic [TAG_W-1:0] lowest_tag;
  logic [TAG_W-1:0] upper_tag;

  assign match_found = |query_match;
  assign upper_found = |query_upper;
  assign lowest_tag = first_set(pnf_pkg::NUM_TAGS'(query_match));
  assign upper_tag = first_set(pnf_pkg::NUM_TAGS'(query_upper));

  assign match_tag = upper_found ? upper_tag : lowest_tag;

  // multi-plane partner candidates, the lowest tag of each plane
  logic [1:0]            pair_found;
  logic [1:0][TAG_W-1:0] pair_tag;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      pair_found[p] = |query_pair[p];
      pair_tag[p] = first_set(pnf_pkg::NUM_TAGS'(query_pair[p]));
    end
  end

  assign payload_re = p2_valid_q & match_found;
  assign payload_raddr = match_tag;
  assign partner_re = {2{p2_valid_q & match_found}} & pair_found;
  assign partner_raddr = pair_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= grant_valid;
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q & match_found;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      p1_lun_q <= grant_lun;
      p1_action_q <= pick_action[grant_lun];
    end
    if (p1_valid_q) begin
      p2_lun_q <= p1_lun_q;
      p2_action_q <= p1_action_q;
    end
    if (p2_valid_q) begin
      p3_lun_q <= p2_lun_q;
      p3_action_q <= p2_action_q;
      p3_tag_q <= match_tag;
      p3_class_q <= entry_class[match_tag];
      p3_block_q <= entry_block[match_tag];
      p3_pair_found_q <= pair_found;
      p3_pair_tag_q <= pair_tag;
    end
  end

endmodule
