// ============================================================================
// wv_model_md.h : block coding shared by the fixed walk and the search
// ============================================================================

#ifndef WV_MODEL_MD_H
#define WV_MODEL_MD_H

#include <cstdint>
#include <string>
#include <vector>

#include "wv_model.h"

namespace wv {

// ----------------------------------------------------------------------------
// Above and left context arrays
// ----------------------------------------------------------------------------

struct MdContext {
    std::vector<uint8_t> above_part;
    std::vector<uint8_t> above_skip;
    std::vector<uint8_t> above_mode;
    std::vector<uint8_t> above_nz[3];
    uint8_t left_part[8];
    uint8_t left_skip[8];
    uint8_t left_mode[16];
    uint8_t left_nz[3][16];

    void reset_above(const Geometry &geometry);
    void reset_left();
};

// ----------------------------------------------------------------------------
// Block shapes and costs
// ----------------------------------------------------------------------------

enum Partition {
    kPartNone  = 0,
    kPartHorz  = 1,
    kPartVert  = 2,
    kPartSplit = 3,
};

// Distortion is the SSE of every coded transform block of the block, luma
// and chroma. Rate is in 1/256 bit.
struct BlockCost {
    uint64_t distortion = 0;
    int64_t rate = 0;
};

// Pixel areas of the three planes, for trying alternatives of one node
struct AreaStore {
    int x = 0;
    int y = 0;
    int size = 0;
    std::vector<uint8_t> planes[3];
    std::vector<MiInfo> units;

    // Pixels of the three planes and the mode info of the node's units
    void save(const FrameState &frame, int luma_x, int luma_y, int luma_size);
    void restore(FrameState &frame) const;
};

// Codes one block of width x height luma pixels (4 and 8 for the sub-8x8
// shapes inside their 8x8) at its mi position, deciding its modes, and
// updates the contexts, the recon and the loop filter list.
bool md_code_block(FrameState &frame, MdContext &ctx, int mi_row, int mi_col, int width,
                   int height, Item &item, BlockCost &cost, std::string &error);

// Entry of the SB's intra estimation table, luma or the chroma of a luma
// block, for a block of size x size luma pixels at (x, y)
const IeEntry &md_table_entry(const FrameState &frame, bool chroma, int x, int y, int size);

// Work units that the budget guard charges for a block, with the inter
// terms on an inter frame of inter_refs enabled references
int md_block_units(const Geometry &geometry, int mi_row, int mi_col, int width, int height,
                   int inter_refs);

// Partition item of a visited node, with its context and code
Item md_partition_item(const FrameState &frame, const MdContext &ctx, int level, int mi_row,
                       int mi_col, int partition);

// Partition rate of a node option, 0 for a node with neither rows nor columns
int md_partition_rate(const CostTables &costs, const Item &part);

// Rates in 1/256 bit (wv_model_rate.cc). The coefficient rate of a
// transform block saturates as the transform unit's rate field does.
constexpr int64_t kTxbRateMax = (1 << 20) - 1;
int64_t txb_rate(const CostTables &costs, const int16_t *level, int tx_size, int tx_type,
                 int plane, int nz_ctx, int eob, int is_inter);

// Multipliers of the frame's qindex and the cost of a block,
// ((R * rdmult + 128) >> 8) + (D << 7)
int64_t rd_multiplier(int qindex);
int64_t rd_satd_lambda(int qindex);
int64_t rd_cost(uint64_t distortion, int64_t rate, int64_t rdmult);

// Partition search of one SB under SEARCH_CTRL (wv_model_search.cc),
// returning the SB's cost
bool search_sb(FrameState &frame, MdContext &ctx, int sb_row, int sb_col,
               std::vector<Item> &items, int64_t &cost, std::string &error);

}  // namespace wv

#endif
