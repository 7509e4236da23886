// Canonical order of a flow key's endpoints

// Each endpoint string is the address then the port, in network order, 144 bits long. The
// strings are compared in four 36-bit chunks, so that the compare and the decision can sit
// in two pipeline stages.
function automatic [3:0] key_chunk_greater;
  input [143:0] src_end;
  input [143:0] dst_end;
  integer part;
  begin
    for (part = 0; part < 4; part = part + 1) begin
      key_chunk_greater[part] = src_end[part*36+:36] > dst_end[part*36+:36];
    end
  end
endfunction

function automatic [3:0] key_chunk_equal;
  input [143:0] src_end;
  input [143:0] dst_end;
  integer part;
  begin
    for (part = 0; part < 4; part = part + 1) begin
      key_chunk_equal[part] = src_end[part*36+:36] == dst_end[part*36+:36];
    end
  end
endfunction

// The source endpoint goes second when its string is the greater one. The lowest chunk's
// equality decides nothing, so it is not taken.
function automatic key_swap;
  input [3:0] part_greater;
  input [3:1] part_equal;
  begin
    key_swap = part_greater[3] || (part_equal[3] && (part_greater[2] || (part_equal[2] &&
        (part_greater[1] || (part_equal[1] && part_greater[0])))));
  end
endfunction

// Reverse byte order so a network-order string lands byte 0 first
function automatic [127:0] byte_swap16;
  input [127:0] value;
  integer b;
  begin
    byte_swap16 = 128'd0;
    for (b = 0; b < 16; b = b + 1) begin
      byte_swap16[b*8+:8] = value[(15-b)*8+:8];
    end
  end
endfunction

function automatic [15:0] byte_swap2;
  input [15:0] value;
  begin
    byte_swap2 = {value[7:0], value[15:8]};
  end
endfunction
