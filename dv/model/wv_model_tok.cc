// ============================================================================
// wv_model_tok.cc : tokenizer, items to symbol records per tile
// ============================================================================

#include <algorithm>
#include <cstdlib>

#include "wv_model.h"

namespace wv {

static int band_of(int tx_size, int position) {
    static const int kBand4x4[16] = {0, 1, 1, 2, 2, 2, 3, 3, 3, 3, 4, 4, 4, 5, 5, 5};
    if (tx_size == kTx4x4) {
        return kBand4x4[position];
    }
    if (position == 0) return 0;
    if (position <= 2) return 1;
    if (position <= 5) return 2;
    if (position <= 9) return 3;
    if (position <= 20) return 4;
    return 5;
}

static int energy_class(int level) {
    level = std::abs(level);
    if (level <= 2) return level;
    if (level <= 4) return 3;
    if (level <= 10) return 4;
    return 5;
}

static void tokenize_tx_block(const TxBlock &block, int ref, std::vector<SymRecord> &out) {
    const int n = 4 << block.tx_size;
    const int count = n * n;
    const int ptype = block.plane ? 1 : 0;
    const ScanOrder &order = scan_order(block.tx_size, block.tx_type);
    const int base = (block.tx_size * 2 + ptype) * 2 + ref;

    auto context_at = [&](int c) {
        if (c == 0) {
            return block.nz_ctx;
        }
        const int a = order.neighbors[2 * c];
        const int b = order.neighbors[2 * c + 1];
        return (1 + energy_class(block.level[a]) + energy_class(block.level[b])) >> 1;
    };

    for (int c = 0; c < block.eob; c++) {
        const int level = block.level[order.scan[c]];
        const int index = (base * 6 + band_of(block.tx_size, c)) * 6 + context_at(c);
        int ctx = index;
        if (c > 0 && block.level[order.scan[c - 1]] == 0) {
            ctx |= 1 << 10;
        }
        if (level < 0) {
            ctx |= 1 << 11;
        }
        out.push_back({kSymCoef, ctx, std::abs(level)});
    }
    if (block.eob < count) {
        const int c = block.eob;
        const int index = (base * 6 + band_of(block.tx_size, c)) * 6 + context_at(c);
        out.push_back({kSymEob, index, 0});
    }
}

// ----------------------------------------------------------------------------
// Count store as the tokenizer keeps it, one word of five fields per entry
// ----------------------------------------------------------------------------

static const int kPartitionWord = 579;
static const int kYModeWord = 595;
static const int kUvModeWord = 603;
static const int kSegIdWord = 623;
static const int kIntraInterWord = 625;
static const int kSingleRefWord = 629;
static const int kInterModeWord = 639;
static const int kMvJointWord = 646;
static const int kMvCompWord = 647;

void tok_counts(const FrameState &frame, std::vector<uint32_t> &counts) {
    counts.assign(kCountWords * kCountFields, 0);
    auto bump = [&](int word, int field) { counts[word * kCountFields + field]++; };

    // Partitions are counted also where nothing is coded
    for (const SbItems &sb : frame.sbs) {
        for (const Item &item : sb.items) {
            if (item.kind == Item::kPartition) {
                bump(kPartitionWord + item.part_ctx, item.partition);
            }
        }
    }
    for (const std::vector<SymRecord> &tile : frame.tile_records) {
        for (const SymRecord &rec : tile) {
            switch (rec.kind) {
            case kSymSkip:
                bump(kCountSkipWord + rec.ctx, rec.value);
                break;
            case kSymUvMode:
                bump(kUvModeWord + rec.ctx * 2 + rec.value / 5, rec.value % 5);
                break;
            case kSymYMode:
                bump(kYModeWord + rec.ctx * 2 + rec.value / 5, rec.value % 5);
                break;
            case kSymSegId:
                bump(kSegIdWord + rec.value / 5, rec.value % 5);
                break;
            case kSymIntraInter:
                bump(kIntraInterWord + rec.ctx, rec.value);
                break;
            case kSymRefFrame:
                bump(kSingleRefWord + 2 * (rec.ctx & 7), rec.value != kRefLast ? 1 : 0);
                if (rec.value != kRefLast) {
                    bump(kSingleRefWord + 2 * ((rec.ctx >> 3) & 7) + 1,
                         rec.value == kRefAltref ? 1 : 0);
                }
                break;
            case kSymInterMode:
                bump(kInterModeWord + rec.ctx, rec.value);
                break;
            case kSymMv:
                if (rec.ctx == 0) {
                    bump(kMvJointWord, rec.value);
                } else {
                    const int base = kMvCompWord + 13 * (rec.ctx - 1);
                    const MvComponentFields fields = mv_component_fields(rec.value);
                    bump(base, fields.sign);
                    bump(base + 1 + fields.mv_class / 5, fields.mv_class % 5);
                    if (fields.mv_class == 0) {
                        bump(base + 4, fields.class0);
                        bump(base + 10 + fields.class0, fields.fp);
                    } else {
                        for (int j = 0; j < fields.mv_class; j++) {
                            bump(base + 5 + j / 2, 2 * (j % 2) + ((fields.bits >> j) & 1));
                        }
                        bump(base + 12, fields.fp);
                    }
                }
                break;
            case kSymCoef:
                if (!((rec.ctx >> 10) & 1)) {
                    bump(rec.ctx & 0x3FF, 4);
                }
                bump(rec.ctx & 0x3FF, std::min(rec.value, 2));
                break;
            case kSymEob:
                bump(rec.ctx & 0x3FF, 3);
                bump(rec.ctx & 0x3FF, 4);
                break;
            default:
                break;
            }
        }
    }
}

// Size group of a block of 8x8 or larger from its luma width and height
static int size_group(int width, int height) {
    const int side = std::min(width, height);
    return side >= 32 ? 3 : (side >= 16 ? 2 : 1);
}

void tok_frame(FrameState &frame) {
    const Geometry &geometry = frame.geometry;
    const int tiles = 1 << geometry.tile_cols_log2;
    const bool inter = frame.rules.frame_type == 1;
    frame.tile_records.assign(tiles, {});

    for (const SbItems &sb : frame.sbs) {
        const int tile = geometry.tile_of_sb_col(sb.sb_col);
        std::vector<SymRecord> &out = frame.tile_records[tile];
        for (const Item &item : sb.items) {
            switch (item.kind) {
            case Item::kPartition:
                if (item.part_code != 3) {
                    out.push_back({kSymPartition, item.part_ctx | (item.part_code << 4),
                                   item.partition});
                }
                break;

            case Item::kBlock: {
                if (!frame.segment.empty()) {
                    out.push_back({kSymSegId, 0, item.seg_id});
                }
                out.push_back({kSymSkip, item.skip_ctx, item.skip});

                const bool inter_block = inter && item.ref_frame != kRefIntra;
                if (inter) {
                    out.push_back({kSymIntraInter, item.intra_inter_ctx, inter_block ? 1 : 0});
                }
                if (inter_block) {
                    out.push_back({kSymRefFrame, item.ref_p1_ctx | (item.ref_p2_ctx << 3),
                                   item.ref_frame});
                    out.push_back({kSymInterMode, item.mode_ctx, item.inter_mode});
                    if (item.inter_mode == kNewMv) {
                        out.push_back({kSymMv, 0, mv_joint(item.mvd)});
                        if (item.mvd.row != 0) {
                            out.push_back({kSymMv, 1, item.mvd.row});
                        }
                        if (item.mvd.col != 0) {
                            out.push_back({kSymMv, 2, item.mvd.col});
                        }
                    }
                    for (const TxBlock &block : item.tx_blocks) {
                        tokenize_tx_block(block, 1, out);
                    }
                    break;
                }

                // Sub-8x8 shapes code one mode per 4x4 column and row they split
                const bool sub8x8 = item.width < 8 || item.height < 8;
                const int group = sub8x8 ? 0 : size_group(item.width, item.height);
                for (int s = 0; s < (sub8x8 ? 4 : 1); s++) {
                    if ((item.width == 8 && (s & 1)) || (item.height == 8 && (s & 2))) {
                        continue;
                    }
                    if (inter) {
                        out.push_back({kSymYMode, group, item.y_mode[s]});
                    } else {
                        out.push_back({kSymKfYMode, item.above_mode[s] * 10 + item.left_mode[s],
                                       item.y_mode[s]});
                    }
                }
                out.push_back({kSymUvMode, item.y_mode[3], item.uv_mode});
                for (const TxBlock &block : item.tx_blocks) {
                    tokenize_tx_block(block, 0, out);
                }
                break;
            }

            case Item::kSbEnd: {
                const int next = sb.sb_col + 1;
                const bool last_in_tile = next == geometry.sb_cols ||
                                          geometry.tile_of_sb_col(next) != tile;
                if (last_in_tile && sb.sb_row == geometry.sb_rows - 1) {
                    out.push_back({kSymTileEnd, 0, 0});
                }
                break;
            }
            }
        }
    }
}

}  // namespace wv
