// ============================================================================
// dw_secded_func.vh: SECDED code geometry functions
// ============================================================================

// Included inside a module body, so it carries no include guard.

// Hamming bits plus one overall parity bit
function integer dw_secded_check_w;
  input integer secded_data_w;
  integer secded_hamming_w;
  begin
    secded_hamming_w = 1;
    while ((1 << secded_hamming_w) < secded_data_w + secded_hamming_w + 1) begin
      secded_hamming_w = secded_hamming_w + 1;
    end
    dw_secded_check_w = secded_hamming_w + 1;
  end
endfunction

// Codeword position of a data bit, skipping the powers of two
function integer dw_secded_position;
  input integer secded_index;
  integer secded_place;
  integer secded_power;
  begin
    secded_place = secded_index + 1;
    secded_power = 1;
    while (secded_power <= secded_place) begin
      secded_place = secded_place + 1;
      secded_power = secded_power << 1;
    end
    dw_secded_position = secded_place;
  end
endfunction
