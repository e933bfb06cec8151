// Issue arbiter of one address channel. Among the partitions with an eligible head it takes the
// lowest class that may issue this cycle and grants round-robin within that class, starting at
// the partition after the last one granted. The three class masks get their own round-robin
// pick side by side, and the class only selects among the results at the end.
module crl_mbr_arbiter
  import crl_mbr_pkg::*;
#(
    parameter int unsigned PARTS = DEFAULT_PARTS
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic   [PARTS-1:0] i_eligible,
    input  class_e [PARTS-1:0] i_class,
    input  logic               i_port_ok,
    output logic   [PARTS-1:0] o_grant
);

  // First request strictly above the last grant, else the first one overall
  function automatic logic [PARTS-1:0] rotate_first(logic [PARTS-1:0] request,
                                                    logic [PARTS-1:0] above_last);
    logic [PARTS-1:0] high;
    logic [PARTS-1:0] first_high;
    logic [PARTS-1:0] first_any;
    logic [PARTS-1:0] seen_high;
    logic [PARTS-1:0] seen_any;
    high = request & above_last;
    // Flat masks rather than a ripple chain, so every bit is a shallow OR tree
    for (int i = 0; i < PARTS; i++) begin
      seen_high[i] = (high & ((PARTS'(1) << i) - PARTS'(1))) != '0;
      seen_any[i]  = (request & ((PARTS'(1) << i) - PARTS'(1))) != '0;
    end
    first_high = high & ~seen_high;
    first_any  = request & ~seen_any;
    return (high != '0) ? first_high : first_any;
  endfunction

  // The pointer is kept as the one-hot last grant, so the wrap mask comes from a register
  logic [PARTS-1:0] last_r;
  logic [PARTS-1:0] above_last;

  // Class masks
  logic [PARTS-1:0] class0;
  logic [PARTS-1:0] class1;
  logic [PARTS-1:0] class2;
  logic [PARTS-1:0] class1_any_port;
  logic [PARTS-1:0] class2_any_port;
  logic [PARTS-1:0] pick0;
  logic [PARTS-1:0] pick1;
  logic [PARTS-1:0] pick2;

  always_comb begin
    for (int i = 0; i < PARTS; i++) begin
      above_last[i] = (last_r & ((PARTS'(1) << i) - PARTS'(1))) != '0;
    end
  end

  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      class0[part] = i_eligible[part] && i_class[part] == CLASS_0;
      class1_any_port[part] = i_eligible[part] && i_class[part] == CLASS_1;
      class2_any_port[part] = i_eligible[part] && i_class[part] == CLASS_2;
    end
  end

  assign class1 = i_port_ok ? class1_any_port : '0;
  assign class2 = i_port_ok ? class2_any_port : '0;

  // The port bucket arrives late, so classes 1 and 2 are picked without it and it only gates
  // the result
  assign pick0  = rotate_first(class0, above_last);
  assign pick1  = rotate_first(class1_any_port, above_last);
  assign pick2  = rotate_first(class2_any_port, above_last);

  always_comb begin
    if (class0 != '0) begin
      o_grant = pick0;
    end else if (!i_port_ok) begin
      o_grant = '0;
    end else if (class1_any_port != '0) begin
      o_grant = pick1;
    end else begin
      o_grant = pick2;
    end
  end

  // Out of reset the last grant is the top partition, so the pointer starts at 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= PARTS'(1) << (PARTS - 1);
    end else if (o_grant != '0) begin
      last_r <= o_grant;
    end
  end

`ifndef SYNTHESIS
  logic [PARTS-1:0] issuable;
  logic [PARTS-1:0] passed_over;

  assign issuable = class0 | class1 | class2;

  // Partitions of the granted class that sit between the pointer and the grant
  always_comb begin
    passed_over = '0;
    for (int part = 0; part < PARTS; part++) begin
      if (o_grant[part]) begin
        for (int other = 0; other < PARTS; other++) begin
          if (i_eligible[other] && i_class[other] == i_class[part] &&
              (above_last[part] ? (above_last[other] && other < part)
                                : (above_last[other] || other < part))) begin
            passed_over[other] = 1'b1;
          end
        end
      end
    end
  end

  a_last_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(last_r));

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));

  a_grant_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_eligible) == '0);

  a_grant_issuable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~issuable) == '0);

  a_work_conserving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issuable != '0 |-> o_grant != '0);

  a_round_robin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_over == '0);

  // Some checks are gated by the sampled reset as well, because the simulator can miss the last
  // reset cycle in disable iff when the bench releases the reset in the time step of the edge.
  // After a one-cycle reset that cycle still holds the state from before the reset.
  a_pointer_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_grant != '0 |=> last_r == $past(
      o_grant
  ));

  for (genvar part = 0; part < PARTS; part++) begin : g_checks
    a_no_grant_none :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_grant[part] |-> i_class[part] != CLASS_NONE);

    a_port_gates_classes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_grant[part] && !i_port_ok |-> i_class[part] == CLASS_0);

    a_class0_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_grant[part] && i_class[part] != CLASS_0 |-> class0 == '0);

    a_class1_before_class2 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_grant[part] && i_class[part] == CLASS_2 |-> class0 == '0 && class1 == '0);
  end
`endif

endmodule
