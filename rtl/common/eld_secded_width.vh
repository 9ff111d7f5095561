// SECDED check width

// Include this once inside every module that calls the function. There is
// no include guard, because a guard would hide the function from every
// module after the first one in a compilation.
function integer eld_secded_check_width;
  input integer data_width;
  integer hamming_bits;
  integer i;
  begin
    hamming_bits = 0;
    for (i = 31; i >= 1; i = i - 1) begin
      if ((2 ** i) >= (data_width + i + 1)) begin
        hamming_bits = i;
      end
    end
    eld_secded_check_width = hamming_bits + 1;
  end
endfunction
