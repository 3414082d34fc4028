  // next column: the widest shape, or the narrowest one that covers the rest
  function integer column_width;
    input integer depth;
    input integer remaining;
    integer candidate;
    integer widest;
    integer fit;
    begin
      widest = 0;
      fit = 0;
      for (candidate = 64; candidate >= 8; candidate = candidate - 1) begin
        if (shape_area(depth, candidate) != 0) begin
          if (widest == 0) widest = candidate;
          if (candidate >= remaining) fit = candidate;
        end
      end
      column_width = (fit != 0) ? fit : widest;
    end
  endfunction

  function integer column_offset;
    input integer depth;
    input integer index;
    integer column;
    begin
      column_offset = 0;
      for (column = 0; column < index; column = column + 1) begin
        column_offset = column_offset + column_width(depth, WIDTH - column_offset);
      end
    end
  endfunction

  function integer column_count;
    input integer depth;
    integer covered;
    begin
      column_count = 0;
      covered = 0;
      while (covered < WIDTH) begin
        covered = covered + column_width(depth, WIDTH - covered);
        column_count = column_count + 1;
      end
    end
  endfunction

  function integer tiling_area;
    input integer depth;
    integer column;
    integer covered;
    integer width;
    begin
      tiling_area = 0;
      covered = 0;
      if (column_width(depth, WIDTH) != 0) begin
        for (column = 0; covered < WIDTH; column = column + 1) begin
          width = column_width(depth, WIDTH - covered);
          tiling_area = tiling_area + shape_area(depth, width);
          covered = covered + width;
        end
        tiling_area = tiling_area * ((DEPTH + depth - 1) / depth);
      end
    end
  endfunction

  function integer best_depth;
    input integer unused;
    integer depth;
    integer area;
    integer best_area;
    begin
      best_depth = 0;
      best_area  = 0;
      for (depth = MIN_MACRO_DEPTH; depth <= MAX_MACRO_DEPTH; depth = depth * 2) begin
        area = tiling_area(depth);
        if (area != 0 && (best_area == 0 || area < best_area)) begin
          best_depth = depth;
          best_area  = area;
        end
      end
    end
  endfunction
