// Cycle count and frame events shared by the radio-unit sources
package bz_tbd_pkg;

  localparam int NumUnits = 4;

  // Advanced by the testbench at the falling edge, so every source reads the
  // same value at the rising edge.
  int cycle = 0;

  // Cycle at which a unit's frame had its header (edge 0) or TLAST (edge 1)
  // accepted, by frame index
  int header_cycle[NumUnits][int];
  int last_cycle[NumUnits][int];

  function automatic void clear();
    for (int r = 0; r < NumUnits; r++) begin
      header_cycle[r].delete();
      last_cycle[r].delete();
    end
  endfunction

  function automatic void note(input int unit, input int frame, input int edge_kind, input int at);
    if (edge_kind == 0) header_cycle[unit][frame] = at;
    else last_cycle[unit][frame] = at;
  endfunction

  function automatic bit seen(input int unit, input int frame, input int edge_kind);
    if (edge_kind == 0) return header_cycle[unit].exists(frame);
    return last_cycle[unit].exists(frame);
  endfunction

  function automatic int seen_at(input int unit, input int frame, input int edge_kind);
    if (edge_kind == 0) return header_cycle[unit][frame];
    return last_cycle[unit][frame];
  endfunction

endpackage
