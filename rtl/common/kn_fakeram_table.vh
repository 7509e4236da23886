// ASAP7 macro shapes

// One-port fakeram macros, indexed as in kn_ram_sp_macro
localparam FAKERAM_COUNT = 15;

function integer fakeram_width;
  input integer index;
  begin
    case (index)
      0: fakeram_width = 64;
      1: fakeram_width = 39;
      2: fakeram_width = 256;
      3: fakeram_width = 32;
      4: fakeram_width = 34;
      5: fakeram_width = 21;
      6: fakeram_width = 25;
      7: fakeram_width = 256;
      8: fakeram_width = 28;
      9: fakeram_width = 128;
      10: fakeram_width = 64;
      11: fakeram_width = 46;
      12: fakeram_width = 8;
      13: fakeram_width = 20;
      default: fakeram_width = 22;
    endcase
  end
endfunction

function integer fakeram_depth;
  input integer index;
  begin
    case (index)
      0: fakeram_depth = 128;
      1: fakeram_depth = 2048;
      2: fakeram_depth = 256;
      3: fakeram_depth = 256;
      4: fakeram_depth = 256;
      5: fakeram_depth = 64;
      6: fakeram_depth = 64;
      7: fakeram_depth = 64;
      8: fakeram_depth = 64;
      9: fakeram_depth = 256;
      10: fakeram_depth = 256;
      11: fakeram_depth = 32;
      12: fakeram_depth = 512;
      13: fakeram_depth = 64;
      default: fakeram_depth = 64;
    endcase
  end
endfunction

// Footprint in square microns, including a 2 um placement halo on every side
function integer fakeram_footprint;
  input integer index;
  begin
    case (index)
      0: fakeram_footprint = 530;
      1: fakeram_footprint = 4151;
      2: fakeram_footprint = 3278;
      3: fakeram_footprint = 569;
      4: fakeram_footprint = 595;
      5: fakeram_footprint = 145;
      6: fakeram_footprint = 171;
      7: fakeram_footprint = 1892;
      8: fakeram_footprint = 186;
      9: fakeram_footprint = 1823;
      10: fakeram_footprint = 953;
      11: fakeram_footprint = 153;
      12: fakeram_footprint = 376;
      13: fakeram_footprint = 142;
      default: fakeram_footprint = 150;
    endcase
  end
endfunction

// 1R1W fakeregfile macros, indexed as in kn_ram_1r1w_macro
localparam FAKEREGFILE_COUNT = 3;

function integer fakeregfile_width;
  input integer index;
  begin
    case (index)
      0: fakeregfile_width = 64;
      1: fakeregfile_width = 46;
      default: fakeregfile_width = 64;
    endcase
  end
endfunction

function integer fakeregfile_depth;
  input integer index;
  begin
    case (index)
      0: fakeregfile_depth = 128;
      1: fakeregfile_depth = 32;
      default: fakeregfile_depth = 64;
    endcase
  end
endfunction

function integer fakeregfile_footprint;
  input integer index;
  begin
    case (index)
      0: fakeregfile_footprint = 465;
      1: fakeregfile_footprint = 210;
      default: fakeregfile_footprint = 396;
    endcase
  end
endfunction

// Pick the shape whose tiling has the smallest footprint, then the fewest tiles
function integer macro_select;
  input integer regfile;
  input integer width;
  input integer depth;
  integer index;
  integer count;
  integer macro_width;
  integer macro_depth;
  integer tiles;
  integer cost;
  integer best_cost;
  integer best_tiles;
  begin
    macro_select = 0;
    best_cost = 0;
    best_tiles = 0;
    count = (regfile != 0) ? FAKEREGFILE_COUNT : FAKERAM_COUNT;
    for (index = 0; index < count; index = index + 1) begin
      macro_width = (regfile != 0) ? fakeregfile_width(index) : fakeram_width(index);
      macro_depth = (regfile != 0) ? fakeregfile_depth(index) : fakeram_depth(index);
      tiles = ((width + macro_width - 1) / macro_width) * ((depth + macro_depth - 1) / macro_depth);
      cost = tiles * ((regfile != 0) ? fakeregfile_footprint(index) : fakeram_footprint(index));
      if (index == 0 || cost < best_cost || (cost == best_cost && tiles < best_tiles)) begin
        macro_select = index;
        best_cost = cost;
        best_tiles = tiles;
      end
    end
  end
endfunction

function integer log2_ceil;
  input integer value;
  integer result;
  begin
    result = 0;
    while ((1 << result) < value) result = result + 1;
    log2_ceil = result;
  end
endfunction
