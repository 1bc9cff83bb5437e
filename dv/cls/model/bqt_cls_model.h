// ============================================================================
// bqt_cls_model.h
// Classifier reference model, DPI-C entry points
// ============================================================================

#ifndef BQT_CLS_MODEL_H
#define BQT_CLS_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

// Outcomes of bqt_cls_model_read. LEVEL_C and LEVEL_P give RANGE, because a
// sweep fill can raise a level above what the frames alone leave, and the
// model returns that lower value.
#define BQT_CLS_READ_UNMAPPED 0
#define BQT_CLS_READ_EXACT    1
#define BQT_CLS_READ_RANGE    2

// Core reset: tables, policers and counters to their post-reset values. The
// model keeps SCRATCH, as the block does. After an APB reset alone the
// testbench writes SCRATCH to zero through bqt_cls_model_write.
void bqt_cls_model_reset(unsigned int full_size);

// Core reset into the sizes of a configuration. Returns -1 and changes
// nothing for sizes that the block cannot be built with.
int bqt_cls_model_configure(unsigned int ports, unsigned int services, unsigned int sets,
                            unsigned int profiles, unsigned int maps, unsigned int buffer_beats,
                            unsigned int records, unsigned int max_frame);

// A completed APB write that got no pslverr
void bqt_cls_model_write(unsigned int addr, unsigned int data);

// Read data of a completed APB read
int bqt_cls_model_read(unsigned int addr, unsigned int *data);

// Bytes of an accepted frame in order, then the frame itself. A frame that
// breaks the tkeep rule is pushed as 64 bytes for each beat but the last and
// popcount(tkeep) bytes for the last, so that its length is the
// specification's L.
void bqt_cls_model_byte(unsigned char value);
int bqt_cls_model_frame(unsigned int port, unsigned int time, unsigned int keep_error,
                        unsigned int mac_error, unsigned int *qid, unsigned int *prio,
                        unsigned int *color);

// Buckets of a policer in whole bytes, level 0 class and 1 service
void bqt_cls_model_levels(unsigned int level, unsigned int index, unsigned long long *committed,
                          unsigned long long *peak);

// Buckets of a policer filled to a time, its state unchanged
void bqt_cls_model_levels_at(unsigned int level, unsigned int index, unsigned int time,
                             unsigned long long *committed, unsigned long long *peak);

// Parser alone, on the first 128 bytes of a frame of the given length, with
// byte k of the header in bits 8k+7:8k of the packed words
void bqt_cls_model_parse(const unsigned int *header, unsigned int length, unsigned int *outer_tag,
                         unsigned int *pcp, unsigned int *dei, unsigned int *outer_vid,
                         unsigned int *inner_tag, unsigned int *inner_vid, unsigned int *ipv4,
                         unsigned int *ipv6, unsigned int *dscp, unsigned int *mpls,
                         unsigned int *tc, unsigned int *ptp, unsigned int *ptp_type);

// Policing step of one frame from the lookup's results: drop reason, final
// color, policers and counters. An initial color of 3 counts as red.
int bqt_cls_model_police(unsigned int port, unsigned int time, unsigned int mac_error,
                         unsigned int too_long, unsigned int keep_error, unsigned int runt,
                         unsigned int miss_drop, unsigned int service_off, unsigned int service,
                         unsigned int class_id, unsigned int initial, unsigned int color_aware,
                         unsigned int red_drop, unsigned int express, unsigned int length,
                         unsigned int *color);

// Whole model state, pending frame bytes included
int bqt_cls_model_save(void);
void bqt_cls_model_restore(unsigned int handle);

#ifdef __cplusplus
}
#endif

#endif  // BQT_CLS_MODEL_H
