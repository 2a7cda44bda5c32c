// =============================================================================
// hd_regs.h: registers, counters and host records of the block
// =============================================================================

#ifndef HD_REGS_H
#define HD_REGS_H

#include <stdint.h>

#if defined(__GNUC__) || defined(__clang__)
#define HD_PACKED __attribute__((packed))
#else
#error "hd_regs.h needs a compiler with packed structures"
#endif

// -----------------------------------------------------------------------------
// Register offsets
// -----------------------------------------------------------------------------

#define HD_REG_ID               0x000u
#define HD_REG_VERSION          0x004u
#define HD_REG_CTRL             0x008u
#define HD_REG_STATUS           0x00Cu
#define HD_REG_ERR_STATUS       0x010u
#define HD_REG_IRQ_STATUS       0x014u
#define HD_REG_IRQ_ENABLE       0x018u
#define HD_REG_IRQ_COUNT        0x01Cu
#define HD_REG_IRQ_TIMER        0x020u
#define HD_REG_PAGES            0x028u
#define HD_REG_FIELD_MASK       0x030u
#define HD_REG_MIN_TTL          0x034u
#define HD_REG_ERR_DROP         0x038u
#define HD_REG_POLICY           0x03Cu
#define HD_REG_TOEPLITZ_KEY(n)  (0x040u + 4u * (n))
#define HD_REG_TIMEOUT_EST      0x070u
#define HD_REG_TIMEOUT_CLOSING  0x074u
#define HD_REG_TIMEOUT_CLOSED   0x078u
#define HD_REG_TIMEOUT_UDP      0x07Cu
#define HD_REG_TICK_NS          0x080u
#define HD_REG_ALERT_RATE       0x084u
#define HD_REG_TABLE_BASE_LO    0x090u
#define HD_REG_TABLE_BASE_HI    0x094u
#define HD_REG_SEGMENT_BASE_LO  0x098u
#define HD_REG_SEGMENT_BASE_HI  0x09Cu
#define HD_REG_TIMER_BASE_LO    0x0A0u
#define HD_REG_TIMER_BASE_HI    0x0A4u
#define HD_REG_TABLE_BUCKETS    0x0A8u
#define HD_REG_HIT_BASE_LO      0x0B0u
#define HD_REG_HIT_BASE_HI      0x0B4u
#define HD_REG_HIT_SIZE         0x0B8u
#define HD_REG_HIT_PROD_LO      0x0BCu
#define HD_REG_HIT_PROD_HI      0x0C0u
#define HD_REG_HIT_CONS         0x0C4u
#define HD_REG_EVT_BASE_LO      0x0D0u
#define HD_REG_EVT_BASE_HI      0x0D4u
#define HD_REG_EVT_SIZE         0x0D8u
#define HD_REG_EVT_PROD_LO      0x0DCu
#define HD_REG_EVT_PROD_HI      0x0E0u
#define HD_REG_EVT_CONS         0x0E4u
#define HD_REG_LOAD_ADDR_LO     0x100u
#define HD_REG_LOAD_ADDR_HI     0x104u
#define HD_REG_RETAIN_BASE_LO   0x110u
#define HD_REG_RETAIN_BASE_HI   0x114u
#define HD_REG_RETAIN_PAGES     0x118u
#define HD_REG_RETAIN_WINDOW    0x11Cu
#define HD_REG_RETAIN_AGE       0x120u
#define HD_REG_WHEEL_HORIZON    0x124u
#define HD_REG_SEGMENT_CHUNKS   0x128u
#define HD_REG_SEGMENT_WATERMARK 0x12Cu
#define HD_REG_COUNTER_LO(n)    (0x400u + 8u * (n))
#define HD_REG_COUNTER_HI(n)    (0x404u + 8u * (n))

#define HD_TOEPLITZ_KEY_WORDS   12u
#define HD_ID_VALUE             0x48445049u
#define HD_VERSION_VALUE        0x00010000u

// -----------------------------------------------------------------------------
// Register fields
// -----------------------------------------------------------------------------

// CTRL; TABLE_CLEAR and LOAD_START are write-one-to-start and read zero
#define HD_CTRL_ENABLE          (1u << 0)
#define HD_CTRL_PAUSE           (1u << 1)
#define HD_CTRL_TABLE_CLEAR     (1u << 2)
#define HD_CTRL_LOAD_START      (1u << 3)

// STATUS
#define HD_STATUS_DRAINED       (1u << 0)
#define HD_STATUS_CLEAR_BUSY    (1u << 1)
#define HD_STATUS_LOAD_BUSY     (1u << 2)
#define HD_STATUS_LOAD_DONE     (1u << 3)
#define HD_STATUS_LOAD_REFUSED  (1u << 4)
#define HD_STATUS_LOAD_NUMBER(status) (((status) >> 8) & 0xFFu)

// ERR_STATUS, write one to clear
#define HD_ERR_HBM_READ         (1u << 0)
#define HD_ERR_HBM_WRITE        (1u << 1)
#define HD_ERR_HOST             (1u << 2)
#define HD_ERR_TABLE_FULL       (1u << 3)
#define HD_ERR_LOADER           (1u << 4)

// IRQ_STATUS (write one to clear) and IRQ_ENABLE
#define HD_IRQ_HIT_RING         (1u << 0)
#define HD_IRQ_EVENT_RING       (1u << 1)
#define HD_IRQ_ERROR            (1u << 2)

// IRQ_TIMER and the timeouts count units of 1,024 ns
#define HD_TIME_UNIT_NS         1024u

// PAGES
#define HD_PAGES_IN_USE(v)      ((v) & 0xFFFFu)
#define HD_PAGES_PEAK(v)        (((v) >> 16) & 0xFFFFu)

// FIELD_MASK; a set bit keeps the field in the key
#define HD_FIELD_ADDRESSES      (1u << 0)
#define HD_FIELD_PORTS          (1u << 1)
#define HD_FIELD_PROTOCOL       (1u << 2)
#define HD_FIELD_OUTER_VLAN     (1u << 3)
#define HD_FIELD_INNER_VLAN     (1u << 4)
#define HD_FIELD_ALL            0x1Fu

// ERR_DROP; bit n drops error class n
#define HD_ERR_DROP_CLASS(n)    (1u << (n))

// POLICY; bit 4 is reserved
#define HD_POLICY_UNTRACKED_SHIFT 0u
#define HD_POLICY_UNTRACKED_MASK  (3u << 0)
#define HD_POLICY_SYN_DATA_SHIFT  2u
#define HD_POLICY_SYN_DATA_MASK   (3u << 2)
#define HD_POLICY_WINDOW_CHECK    (1u << 5)
#define HD_POLICY_DISABLED_DROP   (1u << 6)

// Verdicts and pattern action classes
#define HD_VERDICT_FORWARD      0u
#define HD_VERDICT_MIRROR       1u
#define HD_VERDICT_DROP         2u

// Retained store: a 4 KB aligned base, 256 to 2^20 pages of 4 KB followed by
// one 1 KB retainer per page, a window of 1 to 255 pages touched (0 acts as
// 1) and a release age in units of 16 wheel ticks (0 = no release by age)
#define HD_RETAIN_PAGE_BYTES     4096u
#define HD_RETAIN_RETAINER_BYTES 1024u
#define HD_RETAIN_PAGES_MIN      256u
#define HD_RETAIN_PAGES_MAX      (1u << 20)
#define HD_RETAIN_WINDOW_MAX     255u
#define HD_RETAIN_REGION_BYTES(pages) \
  ((uint64_t)(pages) * (HD_RETAIN_PAGE_BYTES + HD_RETAIN_RETAINER_BYTES))

// Segment region: 256 to 262,144 chunks of 256 B in whole words of 64
// chunks (a value outside is clamped), and an eviction watermark in chunks
#define HD_SEGMENT_CHUNK_BYTES   256u
#define HD_SEGMENT_CHUNKS_MIN    256u
#define HD_SEGMENT_CHUNKS_MAX    (1u << 18)
#define HD_SEGMENT_WATERMARK_RESET (HD_SEGMENT_CHUNKS_MAX / 16u)

// HIT_SIZE and EVT_SIZE hold log2 of the ring size in bytes
#define HD_RING_SIZE_LOG2_MIN   12u
#define HD_RING_SIZE_LOG2_MAX   30u

// -----------------------------------------------------------------------------
// Error classes
// -----------------------------------------------------------------------------

enum hd_err_class {
  HD_ERRCLASS_RUNT      = 1,
  HD_ERRCLASS_TRUNCATED = 2,
  HD_ERRCLASS_LENGTH    = 3,
  HD_ERRCLASS_IP_CSUM   = 4,
  HD_ERRCLASS_L4_CSUM   = 5,
  HD_ERRCLASS_HDR_LONG  = 6,
  HD_ERRCLASS_EXT_CHAIN = 7,
  HD_ERRCLASS_LAND      = 8,
  HD_ERRCLASS_NON_IP    = 9,
  HD_ERRCLASS_NON_FLOW  = 10,
  HD_ERRCLASS_FRAGMENT  = 11,
  HD_ERRCLASS_TTL       = 12
};

// -----------------------------------------------------------------------------
// Counters, 64 bits each; a low-word read latches the high word
// -----------------------------------------------------------------------------

enum hd_counter {
  HD_CNT_RX_FRAMES           = 0,
  HD_CNT_RX_BYTES            = 1,
  HD_CNT_TX_FRAMES           = 2,
  HD_CNT_TX_BYTES            = 3,
  HD_CNT_DROP_FRAMES         = 4,
  HD_CNT_MIRROR_FRAMES       = 5,
  HD_CNT_BYPASS_FRAMES       = 6,
  HD_CNT_LOOKUPS             = 7,
  HD_CNT_CELL_HITS           = 8,
  HD_CNT_CELL_MISSES         = 9,
  HD_CNT_REF_CAP_DROPS       = 10,
  HD_CNT_UNTRACKED           = 11,
  HD_CNT_OUT_OF_WINDOW       = 12,
  HD_CNT_RETRANSMIT          = 13,
  HD_CNT_HELD_DROPS          = 14,
  HD_CNT_INSERTS             = 15,
  HD_CNT_DELETES             = 16,
  HD_CNT_TABLE_FULL          = 17,
  HD_CNT_HALF_OPEN_HITS      = 18,
  HD_CNT_HBM_READS           = 19,
  HD_CNT_HBM_WRITES          = 20,
  HD_CNT_HITS                = 21,
  HD_CNT_ALERTS              = 22,
  HD_CNT_ALERTS_DROPPED      = 23,
  HD_CNT_EVICTIONS           = 24,
  HD_CNT_FLOW_ENDS           = 25,
  HD_CNT_HIT_RING_STALL      = 26,
  HD_CNT_EVT_RING_STALL      = 27,
  HD_CNT_MEM_ERRORS          = 28,
  HD_CNT_PAGE_LIMIT_DROPS    = 29,
  HD_CNT_HELD_SEGMENTS       = 30,
  HD_CNT_UNCHECKED           = 31,
  HD_CNT_ERR_BASE            = 32,
  HD_CNT_CONFLICTS           = 45,
  HD_CNT_SEGMENT_ERRORS      = 46,
  HD_CNT_REFUSED_INSERTS     = 47,
  HD_CNT_RETAIN_WINDOW_DROPS = 48,
  HD_CNT_RETAIN_FULL_DROPS   = 49,
  HD_CNT_RETAIN_BUSY_DROPS   = 50,
  HD_CNT_ACK_AHEAD_DROPS     = 51,
  HD_CNT_STRIPPED            = 52,
  HD_CNT_RETAIN_CONFLICTS    = 53,
  HD_CNT_RETAIN_RELEASES     = 54,
  HD_CNT_RETAIN_SLIDES       = 55,
  HD_CNT_PARK_REFUSED        = 56,
  HD_CNT_PARKED_DROPS        = 57,
  HD_CNT_EARLY_DATA_DROPS    = 58,
  HD_CNT_WHEEL_NO_BLOCK      = 59,
  HD_CNT_SYN_DATA            = 60,
  HD_CNT_SYNACK_DROPS        = 61
};

#define HD_CNT_ERR(n)           (HD_CNT_ERR_BASE + (n))
#define HD_COUNTERS             62u

// -----------------------------------------------------------------------------
// Hit ring
// -----------------------------------------------------------------------------

#define HD_HIT_MARKER           0x4842u
#define HD_HIT_PAD_MARKER       0x4850u
#define HD_HIT_BLOCK_MAX        64u
#define HD_HIT_FLAG_CONTINUED   (1u << 0)
#define HD_NO_SLOT              0xFFFFFFFFu

struct hd_hit_header {
  uint16_t marker;
  uint16_t entries;
  uint8_t  dir;
  uint8_t  flags;
  uint16_t engine;
  uint32_t slot;
  uint32_t flow_id;
  uint64_t base_offset;
  uint64_t timestamp;
};

_Static_assert(sizeof(struct hd_hit_header) == 32, "hit block header is 32 bytes");

// An entry holds the pattern ID and the offset of the match's last byte
#define HD_HIT_ENTRY_PATTERN(e) (((e) >> 23) & 0x1FFu)
#define HD_HIT_ENTRY_OFFSET(e)  ((e) & 0x7FFFFFu)

// Bytes of a block with n entries, padded to 16 bytes
#define HD_HIT_BLOCK_BYTES(n)   (32u + 16u * (((n) + 3u) / 4u))

// -----------------------------------------------------------------------------
// Event ring
// -----------------------------------------------------------------------------

#define HD_EVENT_BYTES          128u

enum hd_event_kind {
  HD_EVENT_PAD        = 0,
  HD_EVENT_ALERT      = 1,
  HD_EVENT_EVICTION   = 2,
  HD_EVENT_TABLE_FULL = 3,
  HD_EVENT_FLOW_END   = 4,
  HD_EVENT_ERROR      = 5,
  HD_EVENT_RELEASE    = 6
};

enum hd_alert_reason {
  HD_ALERT_CONFLICT       = 1,
  HD_ALERT_UNCHECKED      = 2,
  HD_ALERT_SYN_DATA       = 3,
  HD_ALERT_HALF_OPEN_LOST = 4,
  HD_ALERT_GAP            = 5,
  HD_ALERT_SYNACK_ACK     = 6
};

enum hd_end_reason {
  HD_END_FIN    = 1,
  HD_END_RST    = 2,
  HD_END_EXPIRY = 3,
  HD_END_REUSE  = 4
};

enum hd_release_reason {
  HD_RELEASE_AGE = 1
};

// A read of a poisoned address is reported as an HBM read error
enum hd_error_reason {
  HD_ERROR_HBM_READ       = 1,
  HD_ERROR_HBM_WRITE      = 2,
  HD_ERROR_HOST           = 4,
  HD_ERROR_TIMER_NO_BLOCK = 5,
  HD_ERROR_TIMER_READ     = 6
};

#define HD_EVENT_FLAG_DIR       (1u << 0)
#define HD_KEY_BYTES            41u

struct hd_event_header {
  uint8_t  kind;
  uint8_t  reason;
  uint16_t flags;
  uint32_t count;
  uint32_t slot;
  uint32_t flow_id;
  uint64_t time_ns;
};

_Static_assert(sizeof(struct hd_event_header) == 24, "event header is 24 bytes");

// The key is one 41-byte little-endian integer: key byte j is key[40 - j]
struct HD_PACKED hd_end_dir {
  uint8_t  spare[3];
  uint8_t  tcp_flags;
  uint64_t bytes;
  uint32_t packets;
};

struct HD_PACKED hd_end_body {
  struct hd_end_dir dir0;
  struct hd_end_dir dir1;
  uint64_t          last_time;
  uint64_t          first_time;
  uint8_t           key[HD_KEY_BYTES];
  uint8_t           spare[15];
};

struct HD_PACKED hd_alert_body {
  uint32_t length;
  uint32_t seq;
  uint8_t  dir;
  uint8_t  key[HD_KEY_BYTES];
  uint8_t  spare[54];
};

#define HD_SKIP_DIR             (1u << 6)
#define HD_SKIP_VALID           (1u << 7)
#define HD_SKIP_RANGES          8u

struct HD_PACKED hd_skip_range {
  uint32_t start_seq;
  uint8_t  length[3];
  uint8_t  flags;
};

struct HD_PACKED hd_evict_body {
  struct hd_skip_range ranges[HD_SKIP_RANGES];
  uint8_t              spare[40];
};

struct HD_PACKED hd_release_body {
  uint32_t ack_point;
  uint32_t scan_point;
  uint16_t pages_freed;
  uint8_t  spare[94];
};

struct HD_PACKED hd_event {
  struct hd_event_header header;
  union HD_PACKED {
    struct hd_end_body   end;
    struct hd_alert_body alert;
    struct hd_evict_body evict;
    struct hd_release_body release;
    uint8_t              raw[HD_EVENT_BYTES - 24];
  } body;
};

_Static_assert(sizeof(struct hd_end_dir) == 16, "flow-end direction block is 16 bytes");
_Static_assert(sizeof(struct hd_end_body) == 104, "flow-end body is 104 bytes");
_Static_assert(sizeof(struct hd_alert_body) == 104, "alert body is 104 bytes");
_Static_assert(sizeof(struct hd_skip_range) == 8, "skipped range is 8 bytes");
_Static_assert(sizeof(struct hd_evict_body) == 104, "eviction body is 104 bytes");
_Static_assert(sizeof(struct hd_release_body) == 104, "release body is 104 bytes");
_Static_assert(sizeof(struct hd_event) == HD_EVENT_BYTES, "event record is 128 bytes");

// -----------------------------------------------------------------------------
// Automaton image
// -----------------------------------------------------------------------------

#define HD_IMAGE_MAGIC          0x43414448u
#define HD_IMAGE_STATES_MAX     4096u
#define HD_IMAGE_ENTRIES_MAX    4096u
#define HD_IMAGE_CLASSES        32u
#define HD_IMAGE_PATTERNS       512u

#define HD_IMAGE_CLASS_MAP      64u
#define HD_IMAGE_ACTIONS        320u
#define HD_IMAGE_OUTPUT_INDEX   1024u
#define HD_IMAGE_OUTPUT_ENTRIES 17408u
#define HD_IMAGE_TRANSITIONS    32768u
#define HD_IMAGE_BYTES(states)  (HD_IMAGE_TRANSITIONS + 64u * (states))

struct hd_image_header {
  uint32_t magic;
  uint32_t states;
  uint32_t entries;
  uint8_t  reserved[52];
};

_Static_assert(sizeof(struct hd_image_header) == 64, "image header is 64 bytes");

// Output index of a state: first entry and number of entries
#define HD_OUTPUT_INDEX(first, count) (((uint32_t)(first) & 0xFFFFu) | (((uint32_t)(count) & 0xFFFu) << 16))

// Transition of state s on class c, next state in bits [11:0]
#define HD_TRANSITION_OFFSET(s, c) (HD_IMAGE_TRANSITIONS + 64u * (s) + 2u * (c))

// -----------------------------------------------------------------------------
// Flow record in HBM, 128 bytes at TABLE_BASE + 128 * slot
// -----------------------------------------------------------------------------

#define HD_RECORD_BYTES         128u

struct HD_PACKED hd_key_line {
  uint16_t timer;
  uint64_t created;
  uint32_t flow_id;
  uint8_t  key[HD_KEY_BYTES];
  uint64_t hashes;
  uint8_t  valid;
};

#define HD_TIMER_STAMP(t)       ((t) & 0x1FFu)
#define HD_TIMER_VALID          (1u << 15)
#define HD_KEY_LINE_VALID       (1u << 0)

#define HD_HASH_BUCKET2(h)      ((uint32_t)((h) & 0x3FFFFFu))
#define HD_HASH_BUCKET1(h)      ((uint32_t)(((h) >> 22) & 0x3FFFFFu))
#define HD_HASH_FINGERPRINT(h)  ((uint32_t)(((h) >> 44) & 0xFu))

_Static_assert(sizeof(struct hd_key_line) == 64, "key line is 64 bytes");

#endif
