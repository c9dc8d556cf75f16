// SECDED code functions

// Return the check-bit count of the extended Hamming code for the given
// number of data bits, including the overall parity bit.
function integer gbf_secded_chk_w;
  input integer secded_data_w;
  integer secded_hamming_w;
  begin
    secded_hamming_w = 1;
    while ((1 << secded_hamming_w) < secded_data_w + secded_hamming_w + 1) begin
      secded_hamming_w = secded_hamming_w + 1;
    end
    gbf_secded_chk_w = secded_hamming_w + 1;
  end
endfunction

// Return the Hamming position of a data bit, counting positions from 1 and
// skipping the powers of two that hold the check bits.
function integer gbf_secded_pos;
  input integer secded_bit;
  integer secded_position;
  integer secded_count;
  begin
    secded_position = 2;
    secded_count = -1;
    while (secded_count < secded_bit) begin
      secded_position = secded_position + 1;
      if ((secded_position & (secded_position - 1)) != 0) secded_count = secded_count + 1;
    end
    gbf_secded_pos = secded_position;
  end
endfunction
