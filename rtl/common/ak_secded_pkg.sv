// Extended Hamming (SECDED) code tables.
package ak_secded_pkg;

  localparam int MaxDataW = 1024;

  // Hamming parity bits needed for a data width
  function automatic int parity_width(int data_w);
    int parity;
    parity = 1;
    while ((1 << parity) < data_w + parity + 1) begin
      parity++;
    end
    return parity;
  endfunction

  // Hamming parity bits plus the overall parity bit
  function automatic int check_width(int data_w);
    return parity_width(data_w) + 1;
  endfunction

  // Codeword positions count from 1. Powers of two hold the parity bits and
  // the data bits fill the other positions in order.
  function automatic int data_position(int index);
    int position;
    int placed;
    position = 0;
    placed   = -1;
    while (placed < index) begin
      position++;
      if ((position & (position - 1)) != 0) begin
        placed++;
      end
    end
    return position;
  endfunction

  // Data bits covered by one parity bit
  function automatic logic [MaxDataW-1:0] parity_mask(int data_w, int parity_index);
    logic [MaxDataW-1:0] mask;
    mask = '0;
    for (int index = 0; index < data_w; index++) begin
      mask[index] = ((data_position(index) >> parity_index) & 1) != 0;
    end
    return mask;
  endfunction

endpackage
