// Single-port RAM wrapper

module lnd_ram_sp #(
    parameter int Depth = 64,
    parameter int Width = 32,
    localparam int AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 en,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    Width-1:0] wdata,
    output logic [    Width-1:0] rdata
);

  // Arrays above this size go to macros, smaller ones stay registers
  localparam int MaxRegisterBits = 4096;
  localparam int NumShapes = 9;

  // Macro shapes, with footprints in hundredths of a square micron, counting the placement
  // halo of 2 um on each side, which makes many small macros cost more than few large ones
  function automatic int shape_depth(int shape);
    case (shape)
      0, 1, 2, 3: return 64;
      4: return 128;
      5, 6, 7: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int shape_width(int shape);
    case (shape)
      0: return 21;
      1: return 25;
      2: return 28;
      3: return 256;
      4: return 64;
      5: return 32;
      6: return 34;
      7: return 256;
      default: return 39;
    endcase
  endfunction

  function automatic int shape_area(int shape);
    case (shape)
      0: return 14455;
      1: return 17110;
      2: return 18630;
      3: return 189230;
      4: return 53043;
      5: return 56856;
      6: return 59478;
      7: return 327800;
      default: return 415070;
    endcase
  endfunction

  // Pick the tiling of least macro area
  function automatic int best_shape();
    int best;
    int best_area;
    int area;
    best = 0;
    best_area = 0;
    for (int shape = 0; shape < NumShapes; shape++) begin
      area = ((Depth + shape_depth(shape) - 1) / shape_depth(shape)) *
          ((Width + shape_width(shape) - 1) / shape_width(shape)) * shape_area(shape);
      if (shape == 0 || area < best_area) begin
        best = shape;
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam bit UseMacros = Depth * Width > MaxRegisterBits;
  localparam int Shape = UseMacros ? best_shape() : 0;
  localparam int MacroDepth = shape_depth(Shape);
  localparam int MacroWidth = shape_width(Shape);
  localparam int MacroAddrWidth = $clog2(MacroDepth);
  localparam int Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int RowSlots = 1 << RowWidth;
  localparam int TileAddrWidth = RowWidth + MacroAddrWidth;
  localparam int PaddedWidth = Columns * MacroWidth;

  if (UseMacros) begin : g_array
    logic [ TileAddrWidth-1:0]                  addr_wide;
    logic [      RowWidth-1:0]                  row;
    logic [MacroAddrWidth-1:0]                  macro_addr;
    logic [   PaddedWidth-1:0]                  wdata_wide;
    logic [          Rows-1:0]                  row_en;
    logic [      RowSlots-1:0][PaddedWidth-1:0] row_rdata;
    /* verilator lint_off UNUSEDSIGNAL */
    // The pad bits of the last column are never read
    logic [   PaddedWidth-1:0]                  rdata_wide;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [      RowWidth-1:0]                  read_row;

    // Pad the address and data to whole tiles
    always_comb begin
      addr_wide = '0;
      addr_wide[AddrWidth-1:0] = addr;
      wdata_wide = '0;
      wdata_wide[Width-1:0] = wdata;
    end

    // Split the address into row and macro word
    assign row        = addr_wide[TileAddrWidth-1:MacroAddrWidth];
    assign macro_addr = addr_wide[MacroAddrWidth-1:0];

    // Enable only the addressed row
    for (genvar r = 0; r < Rows; r++) begin : g_row_en
      assign row_en[r] = en && (row == RowWidth'(unsigned'(r)));
    end

    // Remember the row of a read for the output select
    if (Rows > 1) begin : g_read_row
      logic [RowWidth-1:0] read_row_q;

      always_ff @(posedge clk) begin
        if (en && !we) begin
          read_row_q <= row;
        end
      end

      assign read_row = read_row_q;
    end else begin : g_read_row
      assign read_row = '0;
    end

    assign rdata_wide = row_rdata[read_row];
    assign rdata = rdata_wide[Width-1:0];

    // Rows past the end read as zero
    for (genvar r = Rows; r < RowSlots; r++) begin : g_row_pad
      assign row_rdata[r] = '0;
    end

    // Tiles
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        case (Shape)
          0: begin : g_shape
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (row_en[r]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          1: begin : g_shape
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (row_en[r]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          2: begin : g_shape
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (row_en[r]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          3: begin : g_shape
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en[r]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          4: begin : g_shape
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_en[r]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          5: begin : g_shape
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_en[r]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          6: begin : g_shape
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (row_en[r]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          7: begin : g_shape
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en[r]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          default:
          begin : g_shape
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_en[r]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
        endcase
      end
    end

`ifndef SYNTHESIS
    // Flip stored bits of one word, for tests of the check codes
    event                     flip_event;
    logic [TileAddrWidth-1:0] flip_addr;
    logic [  PaddedWidth-1:0] flip_mask;

    task automatic flip_bits(input logic [AddrWidth-1:0] word, input logic [Width-1:0] mask);
      flip_addr = '0;
      flip_addr[AddrWidth-1:0] = word;
      flip_mask = '0;
      flip_mask[Width-1:0] = mask;
      ->flip_event;
    endtask

    for (genvar r = 0; r < Rows; r++) begin : g_flip_row
      for (genvar c = 0; c < Columns; c++) begin : g_flip_column
        always @(flip_event) begin
          if (flip_addr[TileAddrWidth-1:MacroAddrWidth] == RowWidth'(unsigned'(r))) begin
            g_row[r].g_column[c].g_shape.u_macro.mem_q[flip_addr[MacroAddrWidth-1:0]] ^=
                flip_mask[c*MacroWidth+:MacroWidth];
          end
        end
      end
    end
`endif
  end else begin : g_array
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem_q[addr] <= wdata;
        end else begin
          rdata <= mem_q[addr];
        end
      end
    end

`ifndef SYNTHESIS
    // Flip stored bits of one word
    task automatic flip_bits(input logic [AddrWidth-1:0] word, input logic [Width-1:0] mask);
      mem_q[word] = mem_q[word] ^ mask;
    endtask
`endif
  end

endmodule
