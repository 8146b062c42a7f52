// Interaction schedule of one sample

// The including module defines ARRAY_N, D_MAX, F_MAX and GROUPS and imports
// fsh_pkg and fml_pkg.

typedef struct packed {
  logic              valid;
  logic [31:0]       step;
  logic [31:0]       tile;
  logic [FEAT_W-1:0] row;
  logic [FEAT_W-1:0] col;
  logic              first;
  logic              last;
} fml_tile_t;

typedef struct packed {
  logic              valid;
  logic [FEAT_W-1:0] feature;
  logic [FEAT_W-1:0] col;
  logic [15:0]       mask;
  logic              last;
} fml_row_t;

// Sequencer cycles of a tile
function automatic int fml_dim(logic [DIM_W-1:0] dim);
  return D_MAX == DIM_STEP ? DIM_STEP : int'(dim_value(dim));
endfunction

// Tile and step of a cycle. Shifts keep dividers out of the proofs at D_MAX = 16,
// and the results are not used for negative cycles.
function automatic int fml_tile_of(int cycle, int dim_cycles);
  return D_MAX == DIM_STEP ? cycle >>> $clog2(DIM_STEP) : cycle / dim_cycles;
endfunction

function automatic int fml_step_of(int cycle, int dim_cycles);
  return D_MAX == DIM_STEP ? cycle & (DIM_STEP - 1) : cycle % dim_cycles;
endfunction

// Tiles (I, J), I <= J, less the last one when F mod N is 1
function automatic int fml_tiles(logic [FEAT_W-1:0] last_feature);
  int groups;
  int tiles;
  groups = (int'(last_feature) >> $clog2(ARRAY_N)) + 1;
  tiles  = 0;
  for (int group = 0; group < GROUPS; group++) begin
    if (group < groups) tiles += groups - group;
  end
  if ((int'(last_feature) & (ARRAY_N - 1)) == 0) tiles--;
  return tiles;
endfunction

// Tile t of the walk, row by row
function automatic fml_tile_t fml_tile(logic [FEAT_W-1:0] last_feature, int tile);
  fml_tile_t result;
  int groups;
  int first;
  groups = (int'(last_feature) >> $clog2(ARRAY_N)) + 1;
  first = 0;
  result = '0;
  result.tile = tile;
  for (int group = 0; group < GROUPS; group++) begin
    if (group < groups && tile >= first && tile < first + groups - group) begin
      result.row = FEAT_W'(group * ARRAY_N);
      result.col = FEAT_W'((group + tile - first) * ARRAY_N);
    end
    if (group < groups) first += groups - group;
  end
  result.first = tile == 0;
  result.last  = tile == fml_tiles(last_feature) - 1;
  return result;
endfunction

// Sequencer state in cycle u of the sample, u = 0 one cycle after the start
function automatic fml_tile_t fml_seq(logic [FEAT_W-1:0] last_feature, logic [DIM_W-1:0] dim,
                                      int cycle);
  fml_tile_t result;
  int dim_cycles;
  dim_cycles = fml_dim(dim);
  result = fml_tile(last_feature, fml_tile_of(cycle, dim_cycles));
  result.step = fml_step_of(cycle, dim_cycles);
  result.valid = cycle >= 0 && cycle < fml_tiles(last_feature) * dim_cycles;
  return result;
endfunction

// Output row in cycle v of the sample's output, v = 0 for row 0 of tile 0
function automatic fml_row_t fml_row(logic [FEAT_W-1:0] last_feature, logic [DIM_W-1:0] dim,
                                     int cycle);
  fml_row_t result;
  fml_tile_t tile;
  int dim_cycles;
  int lane_row;
  dim_cycles = fml_dim(dim);
  tile = fml_tile(last_feature, fml_tile_of(cycle, dim_cycles));
  lane_row = fml_step_of(cycle, dim_cycles);
  result = '0;
  result.feature = tile.row + FEAT_W'(lane_row);
  result.col = tile.col;
  for (int lane = 0; lane < ARRAY_N; lane++) begin
    result.mask[lane] = int'(tile.col) + lane <= int'(last_feature) &&
        int'(tile.col) + lane > int'(tile.row) + lane_row;
  end
  result.valid = cycle >= 0 && fml_tile_of(cycle, dim_cycles) < fml_tiles(last_feature) &&
      lane_row < ARRAY_N && result.mask != '0;
  result.last = tile.last && result.feature == last_feature - FEAT_W'(1);
  return result;
endfunction

// Cycle after the start of the sample's last row
function automatic int fml_last_row(logic [FEAT_W-1:0] last_feature, logic [DIM_W-1:0] dim);
  return fml_tiles(last_feature) * fml_dim(dim) + ((int'(last_feature) - 1) & (ARRAY_N - 1)) +
      fml_latency_k(ARRAY_N) - FLAT_WR_DELAY;
endfunction

// Cycle after the start in which the sample's last tile has left
function automatic int fml_busy_end(logic [FEAT_W-1:0] last_feature, logic [DIM_W-1:0] dim);
  return fml_tiles(last_feature) * fml_dim(dim) + ARRAY_N - 1 + fml_latency_k(ARRAY_N) -
      FLAT_WR_DELAY;
endfunction
