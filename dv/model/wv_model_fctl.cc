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
        {"debug_candidates", &config.debug_candidates},
        {"recon_full", &config.recon_full},
        {"dump_ie_table", &config.dump_ie_table},
        {"dump_levels", &config.dump_levels},
        {"dump_counts", &config.dump_counts},
        {"prune_en", &config.prune_en},
        {"guard_en", &config.guard_en},
        {"guard_limit", &config.guard_limit},
        {"search_exhaustive", &config.search_exhaustive},
        {"search_report", &config.search_report},
    };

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
        } else if (key == "roi_ctrl") {
            config.roi_count = bits(value, 2, 0);
            config.roi_enable = bits(value, 3, 3);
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
    return true;
}

// ----------------------------------------------------------------------------
// Dumps
// ----------------------------------------------------------------------------

static const char *kSymNames[] = {"PAD", "PARTITION", "SKIP", "KF_Y_MODE", "UV_MODE",
                                  "SEG_ID", "COEF", "EOB", "TILE_END"};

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

bool Encoder::encode(const uint8_t *nv12, std::vector<uint8_t> &frame_bytes,
                     std::vector<uint8_t> &recon_nv12, std::vector<uint8_t> &recon_buffer,
                     FrameStatus &status, std::string &error) {
    init_tables();
    status.tag = config_.tag;
    status.bytes = 0;
    status.qindex = 0;
    status.lf_level = 0;
    status.keyframe = 0;

    if (!check_config(config_, error)) {
        status.outcome = "CONFIG_ERROR";
        return true;
    }

    // Frame type
    const bool keyframe = frames_committed_ == 0 || config_.width != last_width_ ||
                          config_.height != last_height_ || config_.kf_req;
    if (!keyframe) {
        error = "inter and intra-only frames are not modelled";
        return false;
    }
    if (config_.roi_enable && config_.roi_count > 0) {
        error = "ROI segmentation is not modelled";
        return false;
    }

    FrameState frame;
    frame.config = config_;
    frame.keyframe = keyframe;
    frame.geometry.init(config_.width, config_.height, config_.tile_cols_log2);
    frame.qindex = config_.base_qindex;
    if (config_.lf_override) {
        frame.lf_level = config_.lf_level;
    } else {
        bool defined = false;
        frame.lf_level = lf_level_from_qindex(frame.qindex, keyframe, defined);
        if (!defined) {
            error = "loop filter level selection is not modelled";
            return false;
        }
    }

    load_source(nv12, frame.geometry, frame.source);
    frame.recon.init(frame.geometry);
    prob_setup_frame(frame);

    std::string prefix = config_.dump_prefix;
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
    if (!coded) {
        if (frame.dump_candidates) {
            std::fclose(frame.dump_candidates);
        }
        return false;
    }
    tok_frame(frame);
    bsw_write_frame(frame);
    loop_filter_frame(frame.recon.planes, frame.geometry.mi_rows, frame.geometry.mi_cols,
                      frame.lf_level, frame.lf_blocks);

    if (!prefix.empty()) {
        std::fclose(frame.dump_candidates);
        FILE *items = std::fopen((prefix + ".items.txt").c_str(), "a");
        FILE *symbols = std::fopen((prefix + ".sym.txt").c_str(), "a");
        if (items) {
            dump_items(frame, items, config_.dump_levels != 0);
            std::fclose(items);
        }
        if (symbols) {
            dump_symbols(frame, symbols);
            std::fclose(symbols);
        }
        if (config_.dump_counts) {
            FILE *counts_file = std::fopen((prefix + ".counts.txt").c_str(), "a");
            if (counts_file) {
                std::vector<uint32_t> counts;
                tok_counts(frame, counts);
                std::fprintf(counts_file, "FRAME tag=%d\n", config_.tag);
                for (size_t i = 0; i < counts.size(); i++) {
                    if (counts[i]) {
                        std::fprintf(counts_file, "%zu %zu %u\n", i / 5, i % 5, counts[i]);
                    }
                }
                std::fclose(counts_file);
            }
        }
    }

    store_recon_nv12(frame.recon, frame.geometry, recon_nv12);
    store_recon_buffer(frame.recon, frame.geometry, recon_buffer);
    frame_bytes = frame.frame_bytes;

    frames_committed_++;
    last_width_ = config_.width;
    last_height_ = config_.height;

    status.outcome = "DONE";
    status.bytes = static_cast<int>(frame_bytes.size());
    status.qindex = frame.qindex;
    status.lf_level = frame.lf_level;
    status.keyframe = 1;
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

    std::vector<uint8_t> ivf;
    const char header[] = {'D', 'K', 'I', 'F'};
    ivf.insert(ivf.end(), header, header + 4);
    put_le(ivf, 0, 2);
    put_le(ivf, 32, 2);
    const char fourcc[] = {'V', 'P', '9', '0'};
    ivf.insert(ivf.end(), fourcc, fourcc + 4);
    put_le(ivf, config.width, 2);
    put_le(ivf, config.height, 2);
    put_le(ivf, 30, 4);
    put_le(ivf, 1, 4);
    const size_t count_offset = ivf.size();
    put_le(ivf, 0, 4);
    put_le(ivf, 0, 4);

    std::ofstream recon_file(output_prefix + ".recon.nv12", std::ios::binary);
    std::ofstream stream_file(output_prefix + ".vp9", std::ios::binary);
    std::ofstream full_file;
    if (config.recon_full) {
        full_file.open(output_prefix + ".recon_full.bin", std::ios::binary);
    }
    std::ofstream status_file(output_prefix + ".status.txt");
    if (!recon_file || !status_file || !stream_file) {
        error = "cannot write outputs at " + output_prefix;
        return 2;
    }

    Encoder encoder;
    uint32_t frames = 0;
    uint32_t frames_read = 0;
    std::vector<uint8_t> nv12;
    for (;;) {
        const FrameConfig &frame_config = configs[std::min<size_t>(frames_read, configs.size() - 1)];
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
                    << " lf_level=" << status.lf_level << " keyframe=" << status.keyframe << "\n";
        if (status.outcome != "DONE") {
            continue;
        }
        put_le(ivf, bytes.size(), 4);
        put_le(ivf, frames, 8);
        ivf.insert(ivf.end(), bytes.begin(), bytes.end());
        stream_file.write(reinterpret_cast<const char *>(bytes.data()), bytes.size());
        recon_file.write(reinterpret_cast<const char *>(recon.data()), recon.size());
        if (config.recon_full) {
            full_file.write(reinterpret_cast<const char *>(recon_buffer.data()), recon_buffer.size());
        }
        frames++;
    }
    if (input.gcount() != 0 || frames_read == 0) {
        error = "input " + input_path + " does not hold whole frames";
        return 1;
    }
    for (int i = 0; i < 4; i++) {
        ivf[count_offset + i] = static_cast<uint8_t>(frames >> (8 * i));
    }
    std::ofstream ivf_file(output_prefix + ".ivf", std::ios::binary);
    ivf_file.write(reinterpret_cast<const char *>(ivf.data()), ivf.size());
    if (!ivf_file) {
        error = "cannot write " + output_prefix + ".ivf";
        return 2;
    }
    return 0;
}

}  // namespace wv
