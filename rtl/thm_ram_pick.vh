// ============================================================================
// thm_ram_pick.vh : macro tiling choice shared by the RAM wrappers
// ============================================================================
// Included inside a wrapper after its macro tables (MACRO_TYPES,
// macro_words, macro_bits and macro_area).

  // Rows of one macro type
  function integer macro_rows;
    input integer depth;
    input integer id;
    macro_rows = (depth + macro_words(id) - 1) / macro_words(id);
  endfunction

  // --------------------------------------------------------------------------
  // Tiling choice
  // --------------------------------------------------------------------------
  // The choice is full columns of one macro type and at most one narrower tail
  // column of another. The fewest macros win, then the smaller footprint. The
  // result is packed as main * 16 + tail.
  function integer macro_pick;
    input integer depth;
    input integer width;
    integer main;
    integer tail;
    integer columns;
    integer rest;
    integer count;
    integer area;
    integer best_count;
    integer best_area;
    begin
      macro_pick = 0;
      best_count = 32'h7fff_ffff;
      best_area  = 32'h7fff_ffff;
      for (main = 0; main < MACRO_TYPES; main = main + 1) begin
        columns = width / macro_bits(main);
        rest    = width - columns * macro_bits(main);
        for (tail = 0; tail < MACRO_TYPES; tail = tail + 1) begin
          if ((rest == 0 && tail == main) || (rest > 0 && rest <= macro_bits(tail))) begin
            count = columns * macro_rows(depth, main);
            area  = count * macro_area(main);
            if (rest > 0) begin
              count = count + macro_rows(depth, tail);
              area  = area + macro_rows(depth, tail) * macro_area(tail);
            end
            if (count < best_count || (count == best_count && area < best_area)) begin
              best_count = count;
              best_area  = area;
              macro_pick = main * 16 + tail;
            end
          end
        end
      end
    end
  endfunction
