// Two-way rotating pick

module mw_comb_pick #(
    parameter WIDTH   = 16,
    parameter INDEX_W = 4
) (
    input  wire [  WIDTH-1:0] want,
    input  wire [INDEX_W-1:0] pointer,
    output wire [  WIDTH-1:0] first,
    output wire               first_valid,
    output wire [INDEX_W-1:0] first_index,
    output wire [  WIDTH-1:0] last,
    output wire               last_valid,
    output wire [INDEX_W-1:0] last_index
);
  integer i;

  // Split the requests at the pointer
  reg [WIDTH-1:0] above;
  reg [WIDTH-1:0] ahead;
  reg [WIDTH-1:0] behind;
  reg [WIDTH-1:0] first_pool;
  reg [WIDTH-1:0] last_pool;
  reg [WIDTH-1:0] reversed;
  reg [WIDTH-1:0] reversed_first;
  reg [WIDTH-1:0] last_pick;

  always @(*) begin
    for (i = 0; i < WIDTH; i = i + 1) begin
      above[i] = (i >= pointer);
    end
    ahead = want & above;
    behind = want & ~above;
    first_pool = (ahead != {WIDTH{1'b0}}) ? ahead : want;
    last_pool = (behind != {WIDTH{1'b0}}) ? behind : want;
    for (i = 0; i < WIDTH; i = i + 1) begin
      reversed[i] = last_pool[WIDTH-1-i];
    end
    reversed_first = reversed & (~reversed + 1'b1);
    for (i = 0; i < WIDTH; i = i + 1) begin
      last_pick[i] = reversed_first[WIDTH-1-i];
    end
  end

  // Lowest request at or above the pointer, and highest below it
  assign first = first_pool & (~first_pool + 1'b1);
  assign first_valid = (want != {WIDTH{1'b0}});
  assign last = last_pick;
  assign last_valid = first_valid && (last_pick != first);

  // Encode both picks
  reg [INDEX_W-1:0] first_code;
  reg [INDEX_W-1:0] last_code;

  always @(*) begin
    first_code = {INDEX_W{1'b0}};
    last_code  = {INDEX_W{1'b0}};
    for (i = 0; i < WIDTH; i = i + 1) begin
      first_code = first_code | ({INDEX_W{first[i]}} & i[INDEX_W-1:0]);
      last_code  = last_code | ({INDEX_W{last_pick[i]}} & i[INDEX_W-1:0]);
    end
  end

  assign first_index = first_code;
  assign last_index  = last_code;

endmodule
