// Property macros shared by the proofs and the simulator
`ifndef SCV_FORMAL_ASSERT_SVH
`define SCV_FORMAL_ASSERT_SVH

// The proofs take immediate assertions, because a concurrent one is sampled a step late there and
// costs a step of every induction.
`ifdef FORMAL
`define SCV_ASSERT(name, expr) always_comb if (rst_n) begin : name assert (expr); end
`define SCV_ASSUME(name, expr) always_comb if (rst_n) begin : name assume (expr); end
`define SCV_COVER(name, expr) always_comb if (rst_n) begin : name cover (expr); end
`else
`define SCV_ASSERT(name, expr) name : assert property (@(posedge clk) disable iff (!rst_n) (expr));
`define SCV_ASSUME(name, expr) name : assume property (@(posedge clk) disable iff (!rst_n) (expr));
`define SCV_COVER(name, expr) name : cover property (@(posedge clk) disable iff (!rst_n) (expr));
`endif

`endif
