// ============================================================================
// wv_model_fctl.cc : frame control, configuration and file handling
// ============================================================================

#include <algorithm>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <sstream>

#include "wv_model.h"

namespace wv {

// ----------------------------------------------------------------------------
// Geometry and pictures
// ----------------------------------------------------------------------------

void Geometry::init(int w, int h, int log2_tiles) {
    width = w;
    height = h;
    mi_cols = (w + 7) >> 3;
    mi_rows = (h + 7) >> 3;
    sb_cols = (mi_cols + 7) >> 3;
    sb_rows = (mi_rows + 7) >> 3;
    tile_cols_log2 = log2_tiles;
}

int Geometry::tile_start_sb(int tile) const {
    return (tile * sb_cols) >> tile_cols_log2;
}

int Geometry::tile_of_sb_col(int sb_col) const {
    const int tiles = 1 << tile_cols_log2;
    int tile = 0;
    for (int t = 0; t < tiles; t++) {
        if (tile_start_sb(t) <= sb_col) {
            tile = t;
        }
    }
    return tile;
}

void Picture::init(const Geometry &geometry) {
    planes[0].resize(geometry.sb_cols * 64, geometry.sb_rows * 64);
    planes[1].resize(geometry.sb_cols * 32, geometry.sb_rows * 32);
    planes[2].resize(geometry.sb_cols * 32, geometry.sb_rows * 32);
}

void load_source(const uint8_t *nv12, const Geometry &geometry, Picture &source) {
    source.init(geometry);
    const int w = geometry.width;
    const int h = geometry.height;
    Plane &luma = source.planes[0];
    for (int y = 0; y < luma.height; y++) {
        const int sy = std::min(y, h - 1);
        for (int x = 0; x < luma.width; x++) {
            luma.at(x, y) = nv12[sy * w + std::min(x, w - 1)];
        }
    }
    const uint8_t *chroma = nv12 + static_cast<size_t>(w) * h;
    const int cw = w / 2;
    const int ch = h / 2;
    for (int p = 1; p < 3; p++) {
        Plane &plane = source.planes[p];
        for (int y = 0; y < plane.height; y++) {
            const int sy = std::min(y, ch - 1);
            for (int x = 0; x < plane.width; x++) {
                plane.at(x, y) = chroma[sy * w + 2 * std::min(x, cw - 1) + (p - 1)];
            }
        }
    }
}

void store_recon_nv12(const Picture &recon, const Geometry &geometry, std::vector<uint8_t> &out) {
    const int w = geometry.width;
    const int h = geometry.height;
    out.resize(static_cast<size_t>(w) * h * 3 / 2);
    for (int y = 0; y < h; y++) {
        std::memcpy(&out[static_cast<size_t>(y) * w], recon.planes[0].row(y), w);
    }
    uint8_t *chroma = &out[static_cast<size_t>(w) * h];
    for (int y = 0; y < h / 2; y++) {
        for (int x = 0; x < w / 2; x++) {
            chroma[y * w + 2 * x] = recon.planes[1].at(x, y);
            chroma[y * w + 2 * x + 1] = recon.planes[2].at(x, y);
        }
    }
}

// Whole recon buffer as it sits in DRAM, luma then
// interleaved chroma, both with a stride of sb_cols * 64
void store_recon_buffer(const Picture &recon, const Geometry &geometry, std::vector<uint8_t> &out) {
    const int stride = geometry.sb_cols * 64;
    const int rows = geometry.sb_rows * 64;
    out.assign(static_cast<size_t>(stride) * rows * 3 / 2, 0);
    for (int y = 0; y < rows; y++) {
        std::memcpy(&out[static_cast<size_t>(y) * stride], recon.planes[0].row(y), stride);
    }
    uint8_t *chroma = &out[static_cast<size_t>(stride) * rows];
    for (int y = 0; y < rows / 2; y++) {
        for (int x = 0; x < stride / 2; x++) {
            chroma[static_cast<size_t>(y) * stride + 2 * x] = recon.planes[1].at(x, y);
            chroma[static_cast<size_t>(y) * stride + 2 * x + 1] = recon.planes[2].at(x, y);
        }
    }
}

void store_mv_field(const MiGrid &mi, const Geometry &geometry, std::vector<uint8_t> &out) {
    const int stride = 8 * geometry.sb_cols;
    out.assign(static_cast<size_t>(stride) * 8 * geometry.sb_rows * 8, 0);
    for (int r = 0; r < mi.mi_rows; r++) {
        for (int c = 0; c < mi.mi_cols; c++) {
            const MiInfo &info = mi.at(r, c);
            uint8_t *entry = &out[(static_cast<size_t>(r) * stride + c) * 8];
            entry[0] = static_cast<uint8_t>(info.mv.row & 0xFF);
            entry[1] = static_cast<uint8_t>((info.mv.row >> 8) & 0xFF);
            entry[2] = static_cast<uint8_t>(info.mv.col & 0xFF);
            entry[3] = static_cast<uint8_t>((info.mv.col >> 8) & 0xFF);
            entry[4] = static_cast<uint8_t>(info.ref_frame);
        }
    }
}

// ----------------------------------------------------------------------------
// Configuration file
// ----------------------------------------------------------------------------

static bool parse_number(const std::string &text, long &value) {
    char *end = nullptr;
    value = std::strtol(text.c_str(), &end, 0);
    return end && *end == '\0' && !text.empty();
}

static int bits(long word, int high, int low) {
    return static_cast<int>((static_cast<unsigned long>(word) >> low) & ((1ul << (high - low + 1)) - 1));
}

bool parse_config(const std::string &path, std::vector<FrameConfig> &configs, std::string &error) {
    std::ifstream file(path);
    if (!file) {
        error = "cannot open configuration " + path;
        return false;
    }
    configs.assign(1, FrameConfig());
    FrameConfig config;

    std::map<std::string, int *> fields = {
        {"tag", &config.tag},
        {"kf_req", &config.kf_req},
        {"intra_only", &config.intra_only},
        {"error_res", &config.error_res},
        {"refresh_ctx", &config.refresh_ctx},
        {"frame_parallel", &config.frame_parallel},
        {"frame_ctx_idx", &config.frame_ctx_idx},
        {"reset_ctx", &config.reset_ctx},
        {"tile_cols_log2", &config.tile_cols_log2},
        {"fixed_part", &config.fixed_part},
        {"width", &config.width},
        {"height", &config.height},
        {"base_qindex", &config.base_qindex},
        {"min_qindex", &config.min_qindex},
        {"max_qindex", &config.max_qindex},
        {"rc_mode", &config.rc_mode},
        {"level", &config.lf_level},
        {"level_override", &config.lf_override},
        {"roi_enable", &config.roi_enable},
        {"roi_count", &config.roi_count},
        {"last_slot", &config.last_slot},
        {"golden_slot", &config.golden_slot},
        {"altref_slot", &config.altref_slot},
        {"ref_enable", &config.ref_enable},
        {"refresh_flags", &config.refresh_flags},
        {"target_kbps", &config.target_kbps},
        {"max_kbps", &config.max_kbps},
        {"bucket_ms", &config.bucket_ms},
        {"initial_ms", &config.initial_ms},
        {"frame_dur", &config.frame_dur_us},
        {"layers_m1", &config.layers_m1},
        {"period_m1", &config.period_m1},
        {"layer_restart", &config.layer_restart},
        {"layer_kbps0", &config.layer_kbps[0]},
        {"layer_kbps1", &config.layer_kbps[1]},
        {"layer_kbps2", &config.layer_kbps[2]},
        {"pattern0", &config.pattern[0]},
        {"pattern1", &config.pattern[1]},
        {"pattern2", &config.pattern[2]},
        {"pattern3", &config.pattern[3]},
        {"pattern4", &config.pattern[4]},
        {"pattern5", &config.pattern[5]},
        {"pattern6", &config.pattern[6]},
        {"pattern7", &config.pattern[7]},
        {"abort", &config.abort},
        {"kf_reg", &config.kf_reg},
        {"hold", &config.hold},
        {"debug_candidates", &config.debug_candidates},
        {"recon_full", &config.recon_full},
        {"mv_field", &config.mv_field},
        {"dump_ie_table", &config.dump_ie_table},
        {"dump_levels", &config.dump_levels},
        {"dump_counts", &config.dump_counts},
        {"prune_en", &config.prune_en},
        {"guard_en", &config.guard_en},
        {"guard_limit", &config.guard_limit},
        {"search_exhaustive", &config.search_exhaustive},
        {"search_report", &config.search_report},
        {"layer_streams", &config.layer_streams},
    };
    for (int r = 0; r < 7; r++) {
        const std::string name = "roi" + std::to_string(r);
        fields[name + "_x0"] = &config.roi_x0[r];
        fields[name + "_y0"] = &config.roi_y0[r];
        fields[name + "_x1"] = &config.roi_x1[r];
        fields[name + "_y1"] = &config.roi_y1[r];
        fields[name + "_delta"] = &config.roi_delta[r];
    }

    std::string line;
    int line_number = 0;
    while (std::getline(file, line)) {
        line_number++;
        const size_t hash = line.find('#');
        if (hash != std::string::npos) {
            line.erase(hash);
        }
        line.erase(std::remove_if(line.begin(), line.end(), ::isspace), line.end());
        if (line.empty()) {
            continue;
        }
        if (line == "frame") {
            configs.back() = config;
            config.abort = 0;
            config.kf_reg = 0;
            config.hold = 0;
            configs.push_back(config);
            continue;
        }
        const size_t eq = line.find('=');
        if (eq == std::string::npos) {
            error = path + ":" + std::to_string(line_number) + ": expected key=value";
            return false;
        }
        std::string key = line.substr(0, eq);
        const std::string text = line.substr(eq + 1);
        std::transform(key.begin(), key.end(), key.begin(), ::tolower);

        if (key == "dump_prefix") {
            config.dump_prefix = text;
            continue;
        }
        long value = 0;
        if (!parse_number(text, value)) {
            error = path + ":" + std::to_string(line_number) + ": bad number " + text;
            return false;
        }

        // Whole descriptor words
        if (key == "frame_ctrl") {
            config.tag = bits(value, 15, 0);
            config.kf_req = bits(value, 16, 16);
            config.intra_only = bits(value, 17, 17);
            config.error_res = bits(value, 18, 18);
            config.refresh_ctx = bits(value, 19, 19);
            config.frame_parallel = bits(value, 20, 20);
            config.frame_ctx_idx = bits(value, 22, 21);
            config.reset_ctx = bits(value, 24, 23);
            config.tile_cols_log2 = bits(value, 27, 25);
            config.fixed_part = bits(value, 30, 28);
        } else if (key == "frame_size") {
            config.width = bits(value, 12, 0);
            config.height = bits(value, 28, 16);
        } else if (key == "qp_ctrl") {
            config.base_qindex = bits(value, 7, 0);
            config.min_qindex = bits(value, 15, 8);
            config.max_qindex = bits(value, 23, 16);
            config.rc_mode = bits(value, 25, 24);
        } else if (key == "lf_ctrl") {
            config.lf_level = bits(value, 5, 0);
            config.lf_override = bits(value, 6, 6);
        } else if (key == "search_ctrl") {
            config.prune_en = bits(value, 0, 0);
            config.guard_en = bits(value, 1, 1);
            config.guard_limit = bits(value, 31, 16);
        } else if (key == "ref_ctrl") {
            config.last_slot = bits(value, 2, 0);
            config.golden_slot = bits(value, 5, 3);
            config.altref_slot = bits(value, 8, 6);
            config.ref_enable = bits(value, 11, 9);
            config.refresh_flags = bits(value, 19, 12);
        } else if (key == "buf_ctrl") {
            config.bucket_ms = bits(value, 15, 0);
            config.initial_ms = bits(value, 31, 16);
        } else if (key == "layer_ctrl") {
            config.layers_m1 = bits(value, 1, 0);
            config.period_m1 = bits(value, 4, 2);
            config.layer_restart = bits(value, 5, 5);
        } else if (key == "roi_ctrl") {
            config.roi_count = bits(value, 2, 0);
            config.roi_enable = bits(value, 3, 3);
        } else if (key.size() > 6 && key.compare(key.size() - 6, 6, "_delta") == 0 &&
                   fields.count(key)) {
            // An 8-bit field, so 0xEC and -20 are the same delta
            *fields[key] = static_cast<int8_t>(value & 0xFF);
        } else if (fields.count(key)) {
            *fields[key] = static_cast<int>(value);
        } else {
            // Other descriptor words and the global registers do not change the stream
            continue;
        }
    }
    configs.back() = config;
    return true;
}

FrameConfig config_from_words(const uint32_t *words) {
    FrameConfig config;
    const long frame_ctrl = words[0];
    config.tag = bits(frame_ctrl, 15, 0);
    config.kf_req = bits(frame_ctrl, 16, 16);
    config.intra_only = bits(frame_ctrl, 17, 17);
    config.error_res = bits(frame_ctrl, 18, 18);
    config.refresh_ctx = bits(frame_ctrl, 19, 19);
    config.frame_parallel = bits(frame_ctrl, 20, 20);
    config.frame_ctx_idx = bits(frame_ctrl, 22, 21);
    config.reset_ctx = bits(frame_ctrl, 24, 23);
    config.tile_cols_log2 = bits(frame_ctrl, 27, 25);
    config.fixed_part = bits(frame_ctrl, 30, 28);
    config.width = bits(words[1], 12, 0);
    config.height = bits(words[1], 28, 16);
    config.last_slot = bits(words[2], 2, 0);
    config.golden_slot = bits(words[2], 5, 3);
    config.altref_slot = bits(words[2], 8, 6);
    config.ref_enable = bits(words[2], 11, 9);
    config.refresh_flags = bits(words[2], 19, 12);
    config.base_qindex = bits(words[11], 7, 0);
    config.min_qindex = bits(words[11], 15, 8);
    config.max_qindex = bits(words[11], 23, 16);
    config.rc_mode = bits(words[11], 25, 24);
    config.lf_level = bits(words[12], 5, 0);
    config.lf_override = bits(words[12], 6, 6);
    config.target_kbps = static_cast<int>(words[13]);
    config.max_kbps = static_cast<int>(words[14]);
    config.bucket_ms = bits(words[15], 15, 0);
    config.initial_ms = bits(words[15], 31, 16);
    config.frame_dur_us = static_cast<int>(words[16]);
    config.layers_m1 = bits(words[17], 1, 0);
    config.period_m1 = bits(words[17], 4, 2);
    config.layer_restart = bits(words[17], 5, 5);
    for (int p = 0; p < 8; p++) {
        config.pattern[p] = static_cast<int>(words[18 + p]);
    }
    for (int l = 0; l < 3; l++) {
        config.layer_kbps[l] = static_cast<int>(words[26 + l]);
    }
    config.roi_count = bits(words[29], 2, 0);
    config.roi_enable = bits(words[29], 3, 3);
    for (int r = 0; r < 7; r++) {
        const long first = words[30 + 2 * r];
        const long second = words[31 + 2 * r];
        config.roi_x0[r] = bits(first, 9, 0);
        config.roi_y0[r] = bits(first, 19, 10);
        config.roi_delta[r] = static_cast<int8_t>(bits(first, 27, 20));
        config.roi_x1[r] = bits(second, 9, 0);
        config.roi_y1[r] = bits(second, 19, 10);
    }
    return config;
}

bool check_config(const FrameConfig &config, std::string &error) {
    const int sb_cols = (config.width + 63) / 64;
    if ((config.width & 1) || (config.height & 1) || config.width < 16 || config.width > 4096 ||
        config.height < 16 || config.height > 2304) {
        error = "CONFIG_ERROR frame size";
        return false;
    }
    if (config.tile_cols_log2 != 0 &&
        (config.tile_cols_log2 > 3 || (sb_cols >> config.tile_cols_log2) < 4)) {
        error = "CONFIG_ERROR tile_cols_log2";
        return false;
    }
    if (config.fixed_part > 5 || config.rc_mode > 2) {
        error = "CONFIG_ERROR fixed_part or rc_mode";
        return false;
    }
    if (config.base_qindex == 0 || (config.rc_mode != 0 && config.min_qindex == 0)) {
        error = "CONFIG_ERROR qindex 0";
        return false;
    }
    if (config.layers_m1 > 2) {
        error = "CONFIG_ERROR layers_m1";
        return false;
    }
    const int kRateMax = 1048575;
    const bool bucket_mode = config.rc_mode == 1 || config.rc_mode == 2;
    if (bucket_mode &&
        (config.min_qindex > config.max_qindex || config.target_kbps < 1 ||
         config.target_kbps > kRateMax || config.frame_dur_us < 1 || config.frame_dur_us > kRateMax ||
         config.bucket_ms == 0 || config.initial_ms > config.bucket_ms)) {
        error = "CONFIG_ERROR rate settings";
        return false;
    }
    if (config.rc_mode == 2 && (config.max_kbps < config.target_kbps || config.max_kbps > kRateMax)) {
        error = "CONFIG_ERROR MAX_KBPS";
        return false;
    }
    if (config.layers_m1 != 0 || config.period_m1 != 0) {
        for (int p = 0; p <= config.period_m1; p++) {
            if ((config.pattern[p] & 3) > config.layers_m1) {
                error = "CONFIG_ERROR pattern layer";
                return false;
            }
        }
        for (int l = 0; bucket_mode && l <= config.layers_m1; l++) {
            if (config.layer_kbps[l] < 1 || config.layer_kbps[l] > kRateMax ||
                (l > 0 && config.layer_kbps[l] < config.layer_kbps[l - 1])) {
                error = "CONFIG_ERROR LAYER_KBPS";
                return false;
            }
        }
    }
    return true;
}

// ----------------------------------------------------------------------------
// Dumps
// ----------------------------------------------------------------------------

static const char *kSymNames[] = {"PAD", "PARTITION", "SKIP", "KF_Y_MODE", "UV_MODE",
                                  "SEG_ID", "COEF", "EOB", "TILE_END", "Y_MODE",
                                  "INTRA_INTER"};

// Where an inter block's NEARESTMV came from: a neighbour as its (row,
// column) offset in 8x8 units, prev for the previous frame's unit, each
// with the suffix /other when found on another reference, or zero
static std::string nearest_source_name(const Item &item) {
    const int source = item.nearest_source;
    if (item.ref_frame == kRefIntra) {
        return "-";
    }
    if (source < 0) {
        return "zero";
    }
    const int position = source % 10;
    const std::string other = source >= 10 ? "/other" : "";
    if (position == 8) {
        return "prev" + other;
    }
    int row = 0;
    int col = 0;
    mv_ref_offset(item.width, item.height, position, row, col);
    return std::to_string(row) + "," + std::to_string(col) + other;
}

static void dump_items(const FrameState &frame, FILE *file, bool levels) {
    for (const SbItems &sb : frame.sbs) {
        std::fprintf(file, "SB row=%d col=%d\n", sb.sb_row, sb.sb_col);
        for (const Item &item : sb.items) {
            if (item.kind == Item::kPartition) {
                std::fprintf(file, "  PARTITION level=%d mi=%d,%d ctx=%d code=%d value=%d\n",
                             item.level, item.mi_row, item.mi_col, item.part_ctx, item.part_code,
                             item.partition);
            } else if (item.kind == Item::kBlock) {
                std::fprintf(file,
                             "  BLOCK mi=%d,%d size=%d tx=%d uvtx=%d skip=%d skip_ctx=%d "
                             "y=%d,%d,%d,%d above=%d,%d,%d,%d left=%d,%d,%d,%d uv=%d "
                             "shape=%dx%d rate=%lld distortion=%llu\n",
                             item.mi_row, item.mi_col, item.block_size, item.tx_size,
                             item.uv_tx_size, item.skip, item.skip_ctx, item.y_mode[0],
                             item.y_mode[1], item.y_mode[2], item.y_mode[3], item.above_mode[0],
                             item.above_mode[1], item.above_mode[2], item.above_mode[3],
                             item.left_mode[0], item.left_mode[1], item.left_mode[2],
                             item.left_mode[3], item.uv_mode, item.width, item.height,
                             static_cast<long long>(item.rate),
                             static_cast<unsigned long long>(item.distortion));
                if (frame.rules.frame_type == 1) {
                    std::fprintf(file,
                                 "    INTER ref=%d mode=%d mv=%d,%d mvd=%d,%d mode_ctx=%d "
                                 "ref_ctx=%d,%d ii_ctx=%d above_inter=%d left_inter=%d "
                                 "nearest_from=%s\n",
                                 item.ref_frame, item.inter_mode, item.mv.row, item.mv.col,
                                 item.mvd.row, item.mvd.col, item.mode_ctx, item.ref_p1_ctx,
                                 item.ref_p2_ctx, item.intra_inter_ctx, item.above_inter,
                                 item.left_inter, nearest_source_name(item).c_str());
                }
                for (const TxBlock &tb : item.tx_blocks) {
                    std::fprintf(file, "    TXB plane=%d x=%d y=%d tx=%d type=%d eob=%d nz_ctx=%d\n",
                                 tb.plane, tb.x, tb.y, tb.tx_size, tb.tx_type, tb.eob, tb.nz_ctx);
                    if (levels) {
                        std::fprintf(file, "     ");
                        for (int16_t level : tb.level) {
                            std::fprintf(file, " %d", level);
                        }
                        std::fprintf(file, "\n");
                    }
                }
            } else {
                std::fprintf(file, "  SB_END\n");
            }
        }
    }
}

static void dump_symbols(const FrameState &frame, FILE *file) {
    for (size_t t = 0; t < frame.tile_records.size(); t++) {
        std::fprintf(file, "TILE %zu records=%zu\n", t, frame.tile_records[t].size());
        for (const SymRecord &rec : frame.tile_records[t]) {
            std::fprintf(file, "%s ctx=%d value=%d\n", kSymNames[rec.kind], rec.ctx, rec.value);
        }
    }
}

// ----------------------------------------------------------------------------
// One frame
// ----------------------------------------------------------------------------

Encoder::Encoder() {
    for (int i = 0; i < 4; i++) {
        state_.contexts[i].set_defaults();
    }
    rc_.reset();
}

RcConfig rc_config(const FrameConfig &config) {
    RcConfig rc;
    rc.mode = config.rc_mode;
    rc.base_qindex = config.base_qindex;
    rc.min_qindex = config.min_qindex;
    rc.max_qindex = config.max_qindex;
    rc.target_kbps = config.target_kbps;
    rc.max_kbps = config.max_kbps;
    rc.frame_dur_us = config.frame_dur_us;
    rc.size_ms = config.bucket_ms;
    rc.initial_ms = config.initial_ms;
    rc.pattern_active = (config.layers_m1 != 0 || config.period_m1 != 0) ? 1 : 0;
    rc.layers_m1 = rc.pattern_active ? config.layers_m1 : 0;
    rc.period_m1 = rc.pattern_active ? config.period_m1 : 0;
    for (int p = 0; p < 8; p++) {
        rc.pattern_layer[p] = config.pattern[p] & 3;
    }
    for (int l = 0; l < 3; l++) {
        rc.layer_kbps[l] = config.layer_kbps[l];
    }
    rc.lf_level = config.lf_level;
    rc.lf_override = config.lf_override;
    return rc;
}

static void write_dumps(const FrameState &frame, const std::vector<uint32_t> &counts) {
    const FrameConfig &config = frame.config;
    const std::string &prefix = config.dump_prefix;
    FILE *items = std::fopen((prefix + ".items.txt").c_str(), "a");
    FILE *symbols = std::fopen((prefix + ".sym.txt").c_str(), "a");
    if (items) {
        dump_items(frame, items, config.dump_levels != 0);
        std::fclose(items);
    }
    if (symbols) {
        dump_symbols(frame, symbols);
        std::fclose(symbols);
    }
    if (config.dump_counts) {
        FILE *counts_file = std::fopen((prefix + ".counts.txt").c_str(), "a");
        if (counts_file) {
            std::fprintf(counts_file, "FRAME tag=%d\n", config.tag);
            for (size_t i = 0; i < counts.size(); i++) {
                if (counts[i]) {
                    std::fprintf(counts_file, "%zu %zu %u\n", i / kCountFields, i % kCountFields,
                                 counts[i]);
                }
            }
            std::fclose(counts_file);
        }
    }
}

bool Encoder::encode(const uint8_t *nv12, std::vector<uint8_t> &frame_bytes,
                     std::vector<uint8_t> &recon_nv12, std::vector<uint8_t> &recon_buffer,
                     FrameStatus &status, std::string &error) {
    init_tables();
    status = FrameStatus();
    status.tag = config_.tag;

    // A register request made before the frame starts is pending like one
    // from an earlier descriptor
    if (config_.kf_reg) {
        state_.kf_pending = 1;
    }

    // A refused descriptor serves its own keyframe request, and its end
    // returns the request to pending
    if (!check_config(config_, error)) {
        if (config_.kf_req) {
            state_.kf_pending = 1;
        }
        status.outcome = "CONFIG_ERROR";
        return true;
    }

    // Frame type against the committed state
    const bool keyframe = state_.frames_committed == 0 || config_.width != state_.last_width ||
                          config_.height != state_.last_height || state_.kf_pending ||
                          config_.kf_req;
    const int frame_type = keyframe ? 0 : (config_.intra_only ? 2 : 1);

    // Requests served by a keyframe stay pending until it commits
    if (keyframe && config_.kf_req) {
        state_.kf_pending = 1;
    }

    // Layer pattern phase. A keyframe restarts the pattern as layer 0, and
    // a frame below the last frame's layer is coded error-resilient.
    const RcConfig rc = rc_config(config_);
    FrameConfig resolved = config_;
    int phase = 0;
    int layer = 0;
    if (rc.pattern_active && !keyframe) {
        phase = (config_.layer_restart || state_.phase > rc.period_m1) ? 0 : state_.phase;
        const int word = config_.pattern[phase];
        layer = word & 3;
        resolved.ref_enable = (word >> 2) & 7;
        resolved.last_slot = (word >> 5) & 7;
        resolved.golden_slot = (word >> 8) & 7;
        resolved.altref_slot = (word >> 11) & 7;
        resolved.refresh_flags = (word >> 14) & 0xFF;
        if (layer < state_.last_layer) {
            resolved.error_res = 1;
        }
    }
    const int next_phase = phase == rc.period_m1 ? 0 : phase + 1;

    // An inter frame codes all three reference slots, and each must hold a
    // buffer of the frame's size
    if (frame_type == 1) {
        const int slots[3] = {resolved.last_slot, resolved.golden_slot, resolved.altref_slot};
        bool valid = resolved.ref_enable != 0;
        for (int slot : slots) {
            valid = valid && state_.slots[slot].width == config_.width &&
                    state_.slots[slot].height == config_.height;
        }
        if (!valid) {
            status.outcome = "CONFIG_ERROR";
            return true;
        }
    }

    FrameState frame;
    frame.config = resolved;
    frame.keyframe = keyframe;
    frame.show_frame = frame_type == 2 ? 0 : 1;
    frame.layer = layer;
    frame.rules = derive_context_rules(resolved, frame_type);
    frame.last_was_key = state_.last_keyframe;
    frame.geometry.init(config_.width, config_.height, config_.tile_cols_log2);

    // References and the previous frame's MV field, which the decoder uses
    // after a shown frame of the same size unless the frame is
    // error-resilient
    if (frame_type == 1) {
        const int slots[3] = {resolved.last_slot, resolved.golden_slot, resolved.altref_slot};
        for (int r = 0; r < 3; r++) {
            if ((resolved.ref_enable >> r) & 1) {
                frame.refs[r] = state_.slots[slots[r]].recon.get();
                frame.inter_refs++;
            }
        }
        const bool use_prev_mvs = !frame.rules.error_res && state_.last_show &&
                                  state_.last_width == config_.width &&
                                  state_.last_height == config_.height &&
                                  state_.last_mvs.mi_rows == frame.geometry.mi_rows &&
                                  state_.last_mvs.mi_cols == frame.geometry.mi_cols;
        frame.prev_mvs = use_prev_mvs ? &state_.last_mvs : nullptr;
    }

    // Rate control grant
    RcFrame rc_frame;
    rc_frame.layer = layer;
    rc_frame.intra = frame_type == 1 ? 0 : 1;
    rc_frame.keyframe = keyframe ? 1 : 0;
    rc_frame.sbs = frame.geometry.sb_cols * frame.geometry.sb_rows;
    const RcGrant grant = rc_.grant(rc, rc_frame);
    frame.qindex = grant.qindex;
    frame.lf_level = grant.lf_level;
    seg_build_map(frame);

    status.qindex = frame.qindex;
    status.lf_level = frame.lf_level;
    status.keyframe = keyframe ? 1 : 0;
    status.frame_type = frame_type;
    status.layer = frame.layer;
    status.show = frame.show_frame;
    status.refresh = keyframe ? 0xFF : resolved.refresh_flags;

    // A frame aborted in its encode phase changes nothing
    if (config_.abort != 0 && config_.abort != 3) {
        status.outcome = "ABORTED";
        return true;
    }
    rc_.enter_write(grant);

    // Context as the decoder loads it, after the frame's own resets
    ProbContext contexts[4];
    for (int i = 0; i < 4; i++) {
        contexts[i] = state_.contexts[i];
    }
    apply_context_resets(frame.rules, contexts);
    frame.context = contexts[frame.rules.ctx_idx];

    load_source(nv12, frame.geometry, frame.source);
    frame.recon.init(frame.geometry);

    const std::string &prefix = config_.dump_prefix;
    if (!prefix.empty()) {
        frame.dump_candidates = std::fopen((prefix + ".cand.txt").c_str(), "a");
        if (config_.dump_ie_table) {
            frame.dump_ie_table = std::fopen((prefix + ".ietable.txt").c_str(), "a");
        }
    }
    const bool coded = md_encode_frame(frame, error);
    if (frame.dump_ie_table) {
        std::fclose(frame.dump_ie_table);
    }
    if (frame.dump_candidates) {
        std::fclose(frame.dump_candidates);
    }
    if (!coded) {
        return false;
    }

    seg_tree_probs(frame);
    tok_frame(frame);
    std::vector<uint32_t> counts;
    tok_counts(frame, counts);
    choose_updates(frame.context, counts, frame_type == 1, frame.updates);
    bsw_write_frame(frame);
    loop_filter_frame(frame.recon.planes, frame.geometry.mi_rows, frame.geometry.mi_cols,
                      frame.lf_level, frame.lf_blocks);
    if (!prefix.empty()) {
        write_dumps(frame, counts);
    }

    store_recon_nv12(frame.recon, frame.geometry, recon_nv12);
    store_recon_buffer(frame.recon, frame.geometry, recon_buffer);
    frame_bytes = frame.frame_bytes;
    const int64_t written = static_cast<int64_t>(frame_bytes.size());

    // Abort in the write phase, then the drop decision
    if (config_.abort == 3) {
        rc_.discard();
        status.outcome = "ABORTED";
        return true;
    }
    status.bytes = static_cast<int>(written);
    if (rc_.overflows(written)) {
        rc_.drop(written);
        state_.phase = next_phase;
        status.outcome = "DROPPED";
        return true;
    }
    rc_.commit(written);

    // Commit: resets, then the refreshed context, then the frame's own flags
    if (frame.rules.refresh_ctx) {
        pending_context(frame, counts, contexts[frame.rules.ctx_idx]);
    }
    for (int i = 0; i < 4; i++) {
        state_.contexts[i] = contexts[i];
    }
    const int refresh = keyframe ? 0xFF : resolved.refresh_flags;
    std::shared_ptr<RefPicture> recon;
    if (refresh != 0) {
        recon = std::make_shared<RefPicture>();
        recon->picture = frame.recon;
        recon->buffer.width = config_.width;
        recon->buffer.height = config_.height;
        recon->buffer.bytes = recon_buffer;
    }
    for (int slot = 0; slot < 8; slot++) {
        if ((refresh >> slot) & 1) {
            state_.slots[slot].width = config_.width;
            state_.slots[slot].height = config_.height;
            state_.slots[slot].recon = recon;
        }
    }
    state_.last_mvs = frame.mi;
    state_.frames_committed++;
    state_.last_width = config_.width;
    state_.last_height = config_.height;
    state_.last_keyframe = keyframe ? 1 : 0;
    state_.last_show = frame.show_frame;
    state_.last_intra_only = frame_type == 2 ? 1 : 0;
    state_.phase = next_phase;
    state_.last_layer = layer;
    if (keyframe) {
        state_.kf_pending = 0;
    }

    status.outcome = "DONE";
    return true;
}

// ----------------------------------------------------------------------------
// Files: NV12 in, IVF, recon and status out
// ----------------------------------------------------------------------------

static void put_le(std::vector<uint8_t> &out, uint64_t value, int bytes) {
    for (int i = 0; i < bytes; i++) {
        out.push_back(static_cast<uint8_t>(value >> (8 * i)));
    }
}

// IVF container, with the frame count kept up to date in the header
static void start_ivf(std::vector<uint8_t> &ivf, int width, int height) {
    const char header[] = {'D', 'K', 'I', 'F'};
    ivf.assign(header, header + 4);
    put_le(ivf, 0, 2);
    put_le(ivf, 32, 2);
    const char fourcc[] = {'V', 'P', '9', '0'};
    ivf.insert(ivf.end(), fourcc, fourcc + 4);
    put_le(ivf, width, 2);
    put_le(ivf, height, 2);
    put_le(ivf, 30, 4);
    put_le(ivf, 1, 4);
    put_le(ivf, 0, 4);
    put_le(ivf, 0, 4);
}

static void add_ivf_frame(std::vector<uint8_t> &ivf, const std::vector<uint8_t> &bytes) {
    const size_t kCountOffset = 24;
    uint32_t frames = 0;
    for (int i = 0; i < 4; i++) {
        frames |= static_cast<uint32_t>(ivf[kCountOffset + i]) << (8 * i);
    }
    put_le(ivf, bytes.size(), 4);
    put_le(ivf, frames, 8);
    ivf.insert(ivf.end(), bytes.begin(), bytes.end());
    frames++;
    for (int i = 0; i < 4; i++) {
        ivf[kCountOffset + i] = static_cast<uint8_t>(frames >> (8 * i));
    }
}

// One-byte header that shows the lowest slot of a refresh mask:
// frame_marker 2, profile 0, show_existing_frame 1, frame_to_show_map_idx
std::vector<uint8_t> show_existing_frame(int refresh) {
    int slot = 0;
    while (slot < 7 && !((refresh >> slot) & 1)) {
        slot++;
    }
    return {static_cast<uint8_t>(0x88 | slot)};
}

int encode_files(const std::string &config_path, const std::string &input_path,
                 const std::string &output_prefix, std::string &error) {
    std::vector<FrameConfig> configs;
    if (!parse_config(config_path, configs, error)) {
        return 2;
    }
    for (const FrameConfig &c : configs) {
        if (c.width <= 0 || c.height <= 0) {
            error = "a descriptor gives no frame size";
            return 2;
        }
    }
    const FrameConfig &config = configs.front();
    if (!config.dump_prefix.empty()) {
        for (const char *suffix : {".cand.txt", ".items.txt", ".sym.txt", ".ietable.txt",
                                   ".counts.txt", ".search.txt"}) {
            std::remove((config.dump_prefix + suffix).c_str());
        }
    }

    std::ifstream input(input_path, std::ios::binary);
    if (!input) {
        error = "cannot open input " + input_path;
        return 2;
    }

    // The stream, and a check stream that shows every hidden frame that
    // refreshes a slot through a show_existing_frame header behind it
    std::vector<uint8_t> ivf;
    std::vector<uint8_t> check;
    start_ivf(ivf, config.width, config.height);
    start_ivf(check, config.width, config.height);

    std::ofstream recon_file(output_prefix + ".recon.nv12", std::ios::binary);
    std::ofstream check_file(output_prefix + ".check.nv12", std::ios::binary);
    std::ofstream stream_file(output_prefix + ".vp9", std::ios::binary);
    std::ofstream full_file;
    if (config.recon_full) {
        full_file.open(output_prefix + ".recon_full.bin", std::ios::binary);
    }
    std::ofstream field_file;
    if (config.mv_field) {
        field_file.open(output_prefix + ".mvf.bin", std::ios::binary);
    }
    std::ofstream status_file(output_prefix + ".status.txt");
    if (!recon_file || !check_file || !status_file || !stream_file) {
        error = "cannot write outputs at " + output_prefix;
        return 2;
    }

    // Coded frames by layer, for the streams without the upper layers
    struct CodedFrame {
        std::vector<uint8_t> bytes;
        std::vector<uint8_t> recon;
        FrameStatus status;
    };
    std::vector<CodedFrame> coded;

    Encoder encoder;
    uint32_t frames_read = 0;
    std::vector<uint8_t> nv12;
    for (;;) {
        FrameConfig frame_config = configs[std::min<size_t>(frames_read, configs.size() - 1)];
        if (frames_read >= configs.size()) {
            frame_config.abort = 0;
            frame_config.kf_reg = 0;
            frame_config.hold = 0;
        }
        const size_t frame_size = static_cast<size_t>(frame_config.width) * frame_config.height * 3 / 2;
        nv12.resize(frame_size);
        if (!input.read(reinterpret_cast<char *>(nv12.data()), frame_size)) {
            break;
        }
        frames_read++;
        encoder.set_config(frame_config);
        std::vector<uint8_t> bytes;
        std::vector<uint8_t> recon;
        std::vector<uint8_t> recon_buffer;
        FrameStatus status;
        if (!encoder.encode(nv12.data(), bytes, recon, recon_buffer, status, error)) {
            return 1;
        }
        status_file << "tag=" << status.tag << " outcome=" << status.outcome
                    << " bytes=" << status.bytes << " qindex=" << status.qindex
                    << " lf_level=" << status.lf_level << " keyframe=" << status.keyframe
                    << " frame_type=" << status.frame_type << " layer=" << status.layer
                    << " show=" << status.show << " refresh=" << status.refresh << "\n";
        if (status.outcome != "DONE") {
            continue;
        }
        add_ivf_frame(ivf, bytes);
        add_ivf_frame(check, bytes);
        stream_file.write(reinterpret_cast<const char *>(bytes.data()), bytes.size());
        recon_file.write(reinterpret_cast<const char *>(recon.data()), recon.size());
        if (!status.show && status.refresh != 0) {
            add_ivf_frame(check, show_existing_frame(status.refresh));
        }
        if (status.show || status.refresh != 0) {
            check_file.write(reinterpret_cast<const char *>(recon.data()), recon.size());
        }
        if (config.recon_full) {
            full_file.write(reinterpret_cast<const char *>(recon_buffer.data()), recon_buffer.size());
        }
        if (config.mv_field) {
            Geometry geometry;
            geometry.init(frame_config.width, frame_config.height, 0);
            std::vector<uint8_t> field;
            store_mv_field(encoder.committed().last_mvs, geometry, field);
            field_file.write(reinterpret_cast<const char *>(field.data()), field.size());
        }
        if (config.layer_streams) {
            coded.push_back({bytes, recon, status});
        }
    }
    if (input.gcount() != 0 || frames_read == 0) {
        error = "input " + input_path + " does not hold whole frames";
        return 1;
    }
    // Check streams of layers 0 to L for every L below the top layer
    int top_layer = 0;
    for (const CodedFrame &frame : coded) {
        top_layer = std::max(top_layer, frame.status.layer);
    }
    for (int limit = 0; limit < top_layer; limit++) {
        const std::string name = output_prefix + ".layers" + std::to_string(limit);
        std::vector<uint8_t> sub;
        start_ivf(sub, config.width, config.height);
        std::ofstream sub_recon(name + ".nv12", std::ios::binary);
        for (const CodedFrame &frame : coded) {
            if (frame.status.layer > limit) {
                continue;
            }
            add_ivf_frame(sub, frame.bytes);
            if (!frame.status.show && frame.status.refresh != 0) {
                add_ivf_frame(sub, show_existing_frame(frame.status.refresh));
            }
            if (frame.status.show || frame.status.refresh != 0) {
                sub_recon.write(reinterpret_cast<const char *>(frame.recon.data()), frame.recon.size());
            }
        }
        std::ofstream sub_file(name + ".ivf", std::ios::binary);
        sub_file.write(reinterpret_cast<const char *>(sub.data()), sub.size());
        if (!sub_file || !sub_recon) {
            error = "cannot write " + name;
            return 2;
        }
    }

    std::ofstream ivf_file(output_prefix + ".ivf", std::ios::binary);
    ivf_file.write(reinterpret_cast<const char *>(ivf.data()), ivf.size());
    std::ofstream check_ivf_file(output_prefix + ".check.ivf", std::ios::binary);
    check_ivf_file.write(reinterpret_cast<const char *>(check.data()), check.size());
    if (!ivf_file || !check_ivf_file) {
        error = "cannot write " + output_prefix + ".ivf";
        return 2;
    }
    return 0;
}

}  // namespace wv
