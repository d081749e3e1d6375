// cheapest tiling, the first kind wins a tie
function integer pick_macro(input integer depth, input integer width);
  integer kind;
  integer cost;
  integer best_cost;
  begin
    pick_macro = 0;
    best_cost  = 0;
    for (kind = 0; kind < MACRO_KINDS; kind = kind + 1) begin
      cost = ((depth + macro_depth(kind) - 1) / macro_depth(kind)) *
          ((width + macro_width(kind) - 1) / macro_width(kind)) * macro_cost(kind);
      if (best_cost == 0 || cost < best_cost) begin
        pick_macro = kind;
        best_cost  = cost;
      end
    end
  end
endfunction
