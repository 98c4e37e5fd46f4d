// Assertion macros

`ifndef OYX_ASSERT_SVH
`define OYX_ASSERT_SVH

// Use the macros without a trailing semicolon, because they expand to
// nothing under SYNTHESIS and a stray semicolon is not a module item.
`ifndef SYNTHESIS

`define OYX_ASSERT_AT(name, clk, rst_n, expr) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (expr)) \
  else $error("%m: assertion failed");

`define OYX_ASSERT(name, expr) \
  `OYX_ASSERT_AT(name, clk_i, rst_ni, expr)

`define OYX_ASSERT_NEVER(name, expr) \
  `OYX_ASSERT_AT(name, clk_i, rst_ni, !(expr))

`define OYX_ASSERT_ONEHOT0(name, vec) \
  `OYX_ASSERT_AT(name, clk_i, rst_ni, $onehot0(vec))

`define OYX_ASSERT_STABLE(name, valid, ready, data) \
  `OYX_ASSERT_AT(name, clk_i, rst_ni, \
                 ((valid) && !(ready)) |=> ((valid) && $stable(data)))

`else

`define OYX_ASSERT_AT(name, clk, rst_n, expr)
`define OYX_ASSERT(name, expr)
`define OYX_ASSERT_NEVER(name, expr)
`define OYX_ASSERT_ONEHOT0(name, vec)
`define OYX_ASSERT_STABLE(name, valid, ready, data)

`endif

`endif
