// RAM macro choice

// Macro tables in words x bits. Single-port fakeram7: 0 256x32, 1 256x34,
// 2 128x64, 3 2048x39, 4 256x256, 5 64x256, 6 64x21, 7 64x25, 8 64x28.
// Two-port fakeregfile: 0 128x64, 1 64x64, 2 32x46.
localparam NMAC = REGFILE ? 3 : 9;

function integer mac_d;
  input integer i;
  begin
    if (REGFILE) begin
      case (i)
        0: mac_d = 128;
        1: mac_d = 64;
        default: mac_d = 32;
      endcase
    end else begin
      case (i)
        2: mac_d = 128;
        3: mac_d = 2048;
        0, 1, 4: mac_d = 256;
        default: mac_d = 64;
      endcase
    end
  end
endfunction

function integer mac_w;
  input integer i;
  begin
    if (REGFILE) begin
      case (i)
        0, 1: mac_w = 64;
        default: mac_w = 46;
      endcase
    end else begin
      case (i)
        0: mac_w = 32;
        1: mac_w = 34;
        2: mac_w = 64;
        3: mac_w = 39;
        4, 5: mac_w = 256;
        6: mac_w = 21;
        7: mac_w = 25;
        default: mac_w = 28;
      endcase
    end
  end
endfunction

// Outline plus halo, in units of 0.1 um x 0.1 um, from the platform LEFs.
function integer mac_area;
  input integer i;
  begin
    if (REGFILE) begin
      case (i)
        0: mac_area = 124 * 376;
        1: mac_area = 124 * 320;
        default: mac_area = 101 * 208;
      endcase
    end else begin
      case (i)
        0: mac_area = 124 * 460;
        1: mac_area = 129 * 460;
        2: mac_area = 207 * 256;
        3: mac_area = 243 * 1706;
        4: mac_area = 373 * 880;
        5: mac_area = 373 * 508;
        6: mac_area = 95 * 152;
        7: mac_area = 171 * 100;
        default: mac_area = 186 * 100;
      endcase
    end
  end
endfunction

// Pick the macro kind with the least total area for a WIDTH x DEPTH array
function integer mw_sel;
  input integer w;
  input integer d;
  integer i, c, best, best_c;
  begin
    best   = 0;
    best_c = 0;
    for (i = 0; i < NMAC; i = i + 1) begin
      c = ((w + mac_w(i) - 1) / mac_w(i)) * ((d + mac_d(i) - 1) / mac_d(i)) * mac_area(i);
      if (i == 0 || c < best_c) begin
        best   = i;
        best_c = c;
      end
    end
    mw_sel = best;
  end
endfunction
