// H-matrix columns of the SEC-DED (72,64) code, included inside a module.
// Data bit j uses the j-th value of weight 3 in ascending order, and the
// last eight bits take the smallest values of weight 5.
  function [CHECK_W-1:0] column;
    input integer bit_index;
    integer value;
    integer count;
    integer found;
    integer position;
    begin
      column = {CHECK_W{1'b0}};
      found  = 0;
      for (value = 0; value < 256; value = value + 1) begin
        count = 0;
        for (position = 0; position < CHECK_W; position = position + 1) begin
          count = count + ((value >> position) & 1);
        end
        if (count == 3 && found < 56) begin
          if (found == bit_index) column = value[CHECK_W-1:0];
          found = found + 1;
        end
      end
      for (value = 0; value < 256; value = value + 1) begin
        count = 0;
        for (position = 0; position < CHECK_W; position = position + 1) begin
          count = count + ((value >> position) & 1);
        end
        if (count == 5 && found < DATA_W) begin
          if (found == bit_index) column = value[CHECK_W-1:0];
          found = found + 1;
        end
      end
    end
  endfunction
