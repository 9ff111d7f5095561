// Timeline entry of a descriptor

// Convert a map descriptor into the timeline entry, as the design notes lay it out
function automatic logic [`ELD_TL_W-1:0] tl_entry(logic [63:0] d);
  logic [`ELD_TL_W-1:0] e;
  e = '0;
  case (d[63:60])
    4'h3: e = {d[27], 1'b1, d[59:52], d[51:36], d[35:30], d[29:28], d[17:0]};
    4'h1: begin
      e[49:48] = 2'd0;
      e[32]    = d[56];
      e[31:0]  = d[31:0];
    end
    4'h2: begin
      e[51]    = d[48];
      e[49:48] = 2'd1;
      e[42:41] = d[59:58];
      e[40]    = d[49];
      e[39:32] = d[57:50];
      e[31:16] = d[47:32];
      e[15:0]  = d[15:0];
    end
    4'h4: begin
      e[49:48] = 2'd2;
      e[41:32] = d[57:48];
      e[31:16] = d[47:32];
      e[15:0]  = d[15:0];
    end
    default: e[49:48] = 2'd3;
  endcase
  return e;
endfunction
