// ============================================================================
// wv_model_tables.h : VP9 constant tables for the encoder model
// ============================================================================

#ifndef WV_MODEL_TABLES_H
#define WV_MODEL_TABLES_H

#include <cstdint>
#include <vector>

namespace wv {

// ----------------------------------------------------------------------------
// Enumerations in specification order
// ----------------------------------------------------------------------------

enum PredMode {
    kDcPred   = 0,
    kVPred    = 1,
    kHPred    = 2,
    kD45Pred  = 3,
    kD135Pred = 4,
    kD117Pred = 5,
    kD153Pred = 6,
    kD207Pred = 7,
    kD63Pred  = 8,
    kTmPred   = 9,
};

enum TxType {
    kDctDct   = 0,
    kAdstDct  = 1,
    kDctAdst  = 2,
    kAdstAdst = 3,
};

enum TxSize {
    kTx4x4   = 0,
    kTx8x8   = 1,
    kTx16x16 = 2,
    kTx32x32 = 3,
};

struct ScanOrder {
    const int16_t *scan;
    const int16_t *iscan;
    const int16_t *neighbors;
};

extern const int16_t kDcQLookup[256];
extern const int16_t kAcQLookup[256];
extern const uint8_t kKfPartitionProbs[16][3];
extern const uint8_t kDefaultSkipProbs[3];
extern const uint8_t kDefaultTxProbs[12];
extern const uint8_t kDefaultInterProbs[296];
extern const uint8_t kModelPareto8[256][8];
extern const uint8_t kDefaultCoefProbs[4][2][2][6][6][3];

void init_tables();
const ScanOrder &scan_order(int tx_size, int tx_type);
const uint8_t *kf_y_mode_probs(int above, int left);
const uint8_t *kf_uv_mode_probs(int y_mode);

}  // namespace wv

#endif
