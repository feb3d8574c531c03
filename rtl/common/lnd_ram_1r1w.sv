// Two-port RAM wrapper, one read and one write port

module lnd_ram_1r1w #(
    parameter int Depth = 64,
    parameter int Width = 32,
    localparam int AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 wr_en,
    input  logic [AddrWidth-1:0] wr_addr,
    input  logic [    Width-1:0] wr_data,
    input  logic                 rd_en,
    input  logic [AddrWidth-1:0] rd_addr,
    output logic [    Width-1:0] rd_data
);

  // Arrays above this size go to macros, smaller ones stay registers
  localparam int MaxRegisterBits = 4096;
  localparam int NumShapes = 3;

  // Macro shapes, with footprints in hundredths of a square micron, counting the placement
  // halo of 2 um on each side
  function automatic int shape_depth(int shape);
    case (shape)
      0: return 32;
      1: return 64;
      default: return 128;
    endcase
  endfunction

  function automatic int shape_width(int shape);
    case (shape)
      0: return 46;
      default: return 64;
    endcase
  endfunction

  function automatic int shape_area(int shape);
    case (shape)
      0: return 20966;
      1: return 39552;
      default: return 46474;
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
    logic [ TileAddrWidth-1:0]                  wr_addr_wide;
    logic [ TileAddrWidth-1:0]                  rd_addr_wide;
    logic [      RowWidth-1:0]                  wr_row;
    logic [      RowWidth-1:0]                  rd_row;
    logic [MacroAddrWidth-1:0]                  wr_macro_addr;
    logic [MacroAddrWidth-1:0]                  rd_macro_addr;
    logic [   PaddedWidth-1:0]                  wr_data_wide;
    logic [          Rows-1:0]                  row_wr_en;
    logic [          Rows-1:0]                  row_rd_en;
    logic [      RowSlots-1:0][PaddedWidth-1:0] row_rd_data;
    /* verilator lint_off UNUSEDSIGNAL */
    // The pad bits of the last column are never read
    logic [   PaddedWidth-1:0]                  rd_data_wide;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [      RowWidth-1:0]                  read_row;

    // Pad the addresses and data to whole tiles
    always_comb begin
      wr_addr_wide = '0;
      wr_addr_wide[AddrWidth-1:0] = wr_addr;
      rd_addr_wide = '0;
      rd_addr_wide[AddrWidth-1:0] = rd_addr;
      wr_data_wide = '0;
      wr_data_wide[Width-1:0] = wr_data;
    end

    // Split the addresses into row and macro word
    assign wr_row        = wr_addr_wide[TileAddrWidth-1:MacroAddrWidth];
    assign rd_row        = rd_addr_wide[TileAddrWidth-1:MacroAddrWidth];
    assign wr_macro_addr = wr_addr_wide[MacroAddrWidth-1:0];
    assign rd_macro_addr = rd_addr_wide[MacroAddrWidth-1:0];

    // Enable only the addressed rows
    for (genvar r = 0; r < Rows; r++) begin : g_row_en
      assign row_wr_en[r] = wr_en && (wr_row == RowWidth'(unsigned'(r)));
      assign row_rd_en[r] = rd_en && (rd_row == RowWidth'(unsigned'(r)));
    end

    // Remember the row of a read for the output select
    if (Rows > 1) begin : g_read_row
      logic [RowWidth-1:0] read_row_q;

      always_ff @(posedge clk) begin
        if (rd_en) begin
          read_row_q <= rd_row;
        end
      end

      assign read_row = read_row_q;
    end else begin : g_read_row
      assign read_row = '0;
    end

    assign rd_data_wide = row_rd_data[read_row];
    assign rd_data = rd_data_wide[Width-1:0];

    // Rows past the end read as zero
    for (genvar r = Rows; r < RowSlots; r++) begin : g_row_pad
      assign row_rd_data[r] = '0;
    end

    // Tiles, every bit written
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        case (Shape)
          0: begin : g_shape
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .wen_in   (row_wr_en[r]),
                .waddr_in (wr_macro_addr),
                .wdata_in (wr_data_wide[c*MacroWidth+:MacroWidth]),
                .wmask_in ({MacroWidth{1'b1}}),
                .rclk     (clk),
                .ren_in   (row_rd_en[r]),
                .raddr_in (rd_macro_addr),
                .rdata_out(row_rd_data[r][c*MacroWidth+:MacroWidth])
            );
          end
          1: begin : g_shape
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .wen_in   (row_wr_en[r]),
                .waddr_in (wr_macro_addr),
                .wdata_in (wr_data_wide[c*MacroWidth+:MacroWidth]),
                .wmask_in ({MacroWidth{1'b1}}),
                .rclk     (clk),
                .ren_in   (row_rd_en[r]),
                .raddr_in (rd_macro_addr),
                .rdata_out(row_rd_data[r][c*MacroWidth+:MacroWidth])
            );
          end
          default:
          begin : g_shape
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .wen_in   (row_wr_en[r]),
                .waddr_in (wr_macro_addr),
                .wdata_in (wr_data_wide[c*MacroWidth+:MacroWidth]),
                .wmask_in ({MacroWidth{1'b1}}),
                .rclk     (clk),
                .ren_in   (row_rd_en[r]),
                .raddr_in (rd_macro_addr),
                .rdata_out(row_rd_data[r][c*MacroWidth+:MacroWidth])
            );
          end
        endcase
      end
    end
  end else begin : g_array
    logic [Width-1:0] mem_q[Depth];

    // Write port
    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem_q[wr_addr] <= wr_data;
      end
    end

    // Read port; a read of the address written in the same cycle sees the old data
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem_q[rd_addr];
      end
    end
  end

endmodule
