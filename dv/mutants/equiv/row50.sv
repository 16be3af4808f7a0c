  // relax: g_bank\[\d\]\.u_bank\.(up_q\[\d+\]|down_q\[\d+\]|win_up|win_down)
  // group: sides g_bank\[\d\]\.u_bank\.(up_q\[\d+\]|down_q\[\d+\]|win_up|win_down)
  // The one-slot bank's sides take the names of its winner's views.

  // SIDES
  // A side holds exists, big, ped, square, diff, ahead, sym and next, from the top bit down.
  // The copies load a different first difference only into a side that is already big. A
  // step keeps such a side big with PED PedMax, and carries the difference only into its
  // square, difference and ahead sum, which nothing else reads.
  localparam integer Sides = 34;
  localparam integer SideWidth = 165;
  localparam integer Big = 163;
  wire [SideWidth-1:0] compared = {26'h3ffffff, 109'd0, 30'h3fffffff};

  integer side;
  always @* begin
    for (side = 0; side < Sides; side = side + 1) begin
      assert (((gold_sides[side*SideWidth+:SideWidth] ^ gate_sides[side*SideWidth+:SideWidth]) & compared) == 0);
      if (gold_sides[side*SideWidth+:SideWidth] != gate_sides[side*SideWidth+:SideWidth]) begin
        assert (gold_sides[side*SideWidth+Big]);
      end
    end
  end
