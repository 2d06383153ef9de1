// ============================================================================
// dw_asap7_tiling.vh: macro kind choice and tiling of a RAM wrapper
// ============================================================================

// Included in the body of an ASAP7 RAM wrapper after its KIND_COUNT and its
// kind_words, kind_bits and kind_area functions. The kind with the least
// macro area over the whole tiling is taken.

function integer tiled_area;
  input integer kind;
  begin
    tiled_area = ((DEPTH + kind_words(kind) - 1) / kind_words(kind)) *
        ((WIDTH + kind_bits(kind) - 1) / kind_bits(kind)) * kind_area(kind);
  end
endfunction

function integer best_kind;
  input integer unused;
  integer kind;
  begin
    best_kind = 0;
    for (kind = 1; kind < KIND_COUNT; kind = kind + 1) begin
      if (tiled_area(kind) < tiled_area(best_kind)) best_kind = kind;
    end
  end
endfunction

localparam KIND = best_kind(0);
localparam TILE_WORDS = kind_words(KIND);
localparam TILE_BITS = kind_bits(KIND);
localparam TILE_ADDR_W = $clog2(TILE_WORDS);
localparam COLUMNS = (WIDTH + TILE_BITS - 1) / TILE_BITS;
localparam BANKS = (DEPTH + TILE_WORDS - 1) / TILE_WORDS;
localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
localparam PAD_W = COLUMNS * TILE_BITS;
localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
