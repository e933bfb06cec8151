// Issue of the request table. A weighted round-robin arbiter picks one partition among those
// with an eligible entry, and that partition's oldest eligible entry goes into the issue register
// in a granted cycle. The oldest entry of every partition is found from the per-partition age
// matrix in parallel with the arbiter, so the age compare stays off the arbiter's path. A read
// that entered the table in the previous cycle still has its fields in the stage register, and
// it takes part as one more candidate beside the entries.
module crl_ingress_issue
  import crl_pkg::*;
#(
    parameter int unsigned ENTRIES = TABLE_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [PARTS-1:0][3:0] i_weight,

    // Table entries
    input logic      [ENTRIES-1:0]              i_eligible,
    input logic      [ENTRIES-1:0][  PARTS-1:0] i_part_eligible,
    input logic      [ENTRIES-1:0][  PARTS-1:0] i_part_onehot,
    input logic      [ENTRIES-1:0][ENTRIES-1:0] i_older_same,
    input issue_op_t [ENTRIES-1:0]              i_op,

    // Staged read
    input logic                    i_stage_eligible,
    input logic      [ENTRIES-1:0] i_stage_onehot,
    input logic      [  PARTS-1:0] i_stage_part,
    input logic      [ENTRIES-1:0] i_stage_older_same,
    input issue_op_t               i_stage_op,

    // Grant from the tag pipeline and the entry that takes it
    input  logic               i_grant,
    output logic               o_issue,
    output logic [ENTRIES-1:0] o_pick,

    // Issue register
    output logic      o_issue_valid,
    output issue_op_t o_issue_op
);

  logic      [  PARTS-1:0][ENTRIES-1:0] part_eligible;
  logic      [  PARTS-1:0]              part_request;
  logic      [  PARTS-1:0]              part_grant;
  logic      [ENTRIES-1:0]              part_oldest;
  logic      [ENTRIES-1:0]              entry_pick;
  logic                                 stage_oldest;
  logic                                 stage_pick;
  logic      [ENTRIES-1:0]              pick;
  logic                                 issue;
  issue_op_t                            issue_op;
  logic                                 issue_valid_r;
  issue_op_t                            issue_op_r;

  // Eligible entries of each partition, from the partition copy of the eligible bits
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        part_eligible[p][i] = i_part_eligible[i][p];
      end
      part_request[p] = (part_eligible[p] != '0) || (i_stage_eligible && i_stage_part[p]);
    end
  end

  assign issue = i_grant && ((i_eligible != '0) || i_stage_eligible);

  crl_wrr_arbiter #(
      .REQUESTERS(PARTS),
      .WEIGHT_W  (4)
  ) u_arbiter (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(part_request),
      .i_weight (i_weight),
      .i_advance(issue),
      .o_grant  (part_grant)
  );

  // Oldest eligible entry of the granted partition. The staged read is younger than every
  // entry, so no entry's age row names it.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      part_oldest[i] = i_eligible[i] && ((i_eligible & i_older_same[i]) == '0);
      entry_pick[i]  = part_oldest[i] && ((i_part_onehot[i] & part_grant) != '0);
    end
    stage_oldest = i_stage_eligible && ((i_eligible & i_stage_older_same) == '0);
    stage_pick = stage_oldest && ((i_stage_part & part_grant) != '0);

    issue_op = i_stage_op & {$bits(issue_op_t) {stage_pick}};
    for (int i = 0; i < ENTRIES; i++) begin
      issue_op |= i_op[i] & {$bits(issue_op_t) {entry_pick[i]}};
    end
  end

  assign pick = entry_pick | (stage_pick ? i_stage_onehot : '0);

  assign o_issue = issue;
  assign o_pick = pick;
  assign o_issue_valid = issue_valid_r;
  assign o_issue_op = issue_op_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= 1'b0;
    end else begin
      issue_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      issue_op_r <= issue_op;
    end
  end

`ifndef SYNTHESIS
  a_issue_after_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue_valid |-> $past(i_grant));
  a_issue_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> $onehot(pick));
  a_pick_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (entry_pick & ~i_eligible) == '0);
  a_stage_pick_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_pick |-> i_stage_eligible);
  a_stage_youngest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stage_eligible |-> (i_stage_onehot & i_eligible) == '0);
`endif

endmodule
