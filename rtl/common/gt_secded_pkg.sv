package gt_secded_pkg;

  // check bits of a hsiao code over data_width bits
  function automatic int check_width(int data_width);
    int width = 4;
    while ((2 ** (width - 1)) - width < data_width) begin
      width++;
    end
    return width;
  endfunction

  function automatic int popcount(int value, int width);
    int count = 0;
    for (int index = 0; index < width; index++) begin
      count += (value >> index) & 1;
    end
    return count;
  endfunction

  // parity-check column of a data bit, odd weight of 3 or more, lightest first
  function automatic int column(int index, int width);
    int found = 0;
    for (int weight = 3; weight <= width; weight += 2) begin
      for (int value = 0; value < 2 ** width; value++) begin
        if (popcount(value, width) == weight) begin
          if (found == index) begin
            return value;
          end
          found++;
        end
      end
    end
    return 0;
  endfunction

endpackage
