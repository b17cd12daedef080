// Extended Hamming code layout, included inside the SECDED encoder and decoder

// Codeword position of a data bit, numbered from 1 and skipping the powers of two
function integer data_pos;
  input integer index;
  integer pos;
  integer count;
  begin
    pos   = 3;
    count = 0;
    while (count < index) begin
      pos = pos + 1;
      if ((pos & (pos - 1)) != 0) begin
        count = count + 1;
      end
    end
    data_pos = pos;
  end
endfunction

// Data bits covered by one Hamming check bit
function [DATA_W-1:0] check_mask;
  input integer check_bit;
  integer index;
  integer pos;
  begin
    for (index = 0; index < DATA_W; index = index + 1) begin
      pos = data_pos(index);
      check_mask[index] = ((pos >> check_bit) & 1) != 0;
    end
  end
endfunction
