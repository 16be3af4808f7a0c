// Number formats shared by the Givens array of the QR unit.
package hx_qr_pkg;

  // FORMATS
  localparam int unsigned Slots = 16;  // row slots of [H; sigma I]
  localparam int unsigned Nodes = 15;  // rotation tree nodes
  localparam int unsigned Leaves = 8;
  localparam int unsigned UpperNodes = Nodes - Leaves;
  localparam int unsigned Columns = 16;  // eight H columns, eight identity columns
  localparam int unsigned WordWidth = 24;  // array entries, 2^-16 units
  localparam int unsigned YWidth = 21;  // reciprocal square root mantissa, U1.20
  localparam int unsigned ExpWidth = 6;  // even shift of the reciprocal square root
  localparam int unsigned CoefWidth = 17;  // rotation coefficients, U1.16

  // LATENCIES
  // cycles from a pivot column at the parameter unit to its node and coefficient outputs
  localparam int unsigned NodeLatency = 9;
  localparam int unsigned CoefLatency = 13;

  typedef logic signed [WordWidth-1:0] word_t;

  typedef struct packed {
    word_t im;
    word_t re;
  } cword_t;

  // per node: leaves 0 to 7, level 2 nodes 8 to 11, level 3 nodes 12 and 13, root 14
  typedef struct packed {
    logic nonzero;  // some pivot entry under the node is not zero
    logic [YWidth-1:0] y;
    logic [ExpWidth-1:0] e;
  } node_t;

  // per node above the leaves, index node - Leaves
  typedef struct packed {
    logic [CoefWidth-1:0] cs;
    logic [CoefWidth-1:0] sn;
  } coef_t;

endpackage
