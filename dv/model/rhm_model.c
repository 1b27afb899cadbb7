/* Rumba-RHM reference model: tracker, due rows, remap table and device oracle */
#include "rhm_model.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_RANKS 16
#define MAX_ROW_BITS 24
#define MAX_RADIUS 4

/* Row flags */
#define ROW_EST_VALID 0x1u
#define ROW_SEEN 0x2u
#define ROW_LOST 0x4u

/* Group flags */
#define GROUP_HOT 0x1u
#define GROUP_SEEN 0x2u

/* Pair counter: low bits count, two sticky report bits */
#define PAIR_COUNT_MASK 0x3fffu
#define PAIR_VIOLATED 0x4000u
#define PAIR_FLIPPED 0x8000u

/* Tracker state of one logical row, kept together for one cache miss per ACT */
typedef struct {
  uint16_t estimate;
  uint16_t true_count;
  uint16_t tag;
  uint16_t pro_tag;
  /* Epoch of the row's last ACT counted in a hot group: the row-count cache
   * may report such an ACT due in its epoch after the boundary, an
   * over-estimate, when it no longer holds the row's count */
  uint16_t hot_tag;
  uint8_t flags;
} row_state_t;

typedef struct {
  int t_rh;
  int slack;
  int t_g;
  int n_pro;
  int blast;
  int t_h;
  int t_g_eff;
  int n_pro_eff;
} thresholds_t;

/* Open-addressing map keyed by global row id */
typedef struct {
  uint32_t key;
  uint32_t value;
  uint32_t epoch;
  uint16_t count;
  uint16_t acts_after;
  uint16_t slack;
  uint8_t late;
  uint8_t soft;
  uint8_t used;
  /* Due rows only: the design has dispatched the row, and a careful ACT has
   * since made it due again (see tracker_act) */
  uint8_t dispatched;
  uint8_t renewed;
  /* Due rows only: renewed, and the slot of the renewal was dropped with its bank */
  uint8_t slot_lost;
  uint16_t renew_count;
  uint16_t renew_acts;
  uint32_t renew_epoch;
  /* Due rows only: last epoch in which an ACT left the row at or above T_H */
  uint32_t reached;
} entry_t;

typedef struct {
  entry_t *slots;
  uint32_t size;
  uint32_t used;
} map_t;

/* A tracker ACT of the last few cycles */
typedef struct {
  int64_t cycle;
  uint32_t bank;
  uint32_t id;
  uint32_t epoch;
} recent_act_t;

#define RECENT_ACTS 4

/* A boundary, by the cycle its completing REF was shown */
typedef struct {
  int64_t cycle;
  uint16_t tag;
} recent_boundary_t;

#define RECENT_BOUNDARIES 4

typedef struct {
  int ready;

  /* Geometry */
  int ranks;
  int bank_groups;
  int banks_per_group;
  int banks_per_rank;
  int banks;
  uint32_t rows;
  int row_bits;
  uint32_t group_rows;
  int group_shift;
  uint32_t groups_per_bank;
  uint32_t total_rows;
  uint32_t total_groups;
  int refs_per_window;
  int radius;
  int slots_per_row;
  uint32_t table_base;
  uint32_t table_rows;
  int refs_per_epoch;

  /* Swizzle */
  int perm[MAX_RANKS][MAX_ROW_BITS];
  uint32_t xor_mask[MAX_RANKS];
  uint32_t *to_phys[MAX_RANKS];
  uint32_t *to_logical[MAX_RANKS];
  int swizzle_dirty;

  /* Thresholds */
  thresholds_t active;
  thresholds_t shadow;
  thresholds_t reset_values;
  int shadow_pending;
  int prev_t_rh;
  int violation_limit;
  int device_threshold;

  /* Epoch and mode */
  uint32_t epoch;
  uint32_t *bank_refs;
  int banks_done;
  int self_refresh[MAX_RANKS];
  int in_reset;
  int enabled;
  int enable_used;
  int enabled_since_reset;
  long long completed_cycle;
  int cache_scrub;
  long long last_drop;
  int failsafe;
  int failsafe_left;
  int64_t failsafe_ended;
  int failsafe_by_boundary;
  int lenient;
  long long tolerated;

  /* Tracker, per logical row and per group */
  row_state_t *row;
  uint16_t *group_count;
  uint16_t *group_tag;
  uint8_t *group_flags;
  recent_act_t recent[RECENT_ACTS];
  int recent_next;

  /* Device, per physical row */
  uint16_t *pair;
  uint32_t *refresh_offset;
  uint32_t *refresh_index;

  map_t due;
  map_t remap;
  map_t reverse;
  map_t slot_epoch;
  map_t careful;
  map_t doubtful;
  map_t dropped;
  int slot_fault_bank;

  /* Tracker scrub passes cut short, by the tag of the epoch they started in,
   * the epoch of each exact row's last ACT, and the rows whose last ACT may
   * have met an entry of an earlier epoch */
  map_t late_pass;
  map_t exact_act;
  map_t aliased;
  recent_boundary_t boundaries[RECENT_BOUNDARIES];
  int boundary_next;

  uint32_t *flips;
  uint32_t flip_head;
  uint32_t flip_tail;
  uint32_t flip_size;

  int64_t counter[RHM_MODEL_NUM_CNT];
  int64_t config_errors;
  int64_t cycle;
  int max_messages;
  int messages;
} model_t;

static model_t m;

static void note(const char *format, ...) {
  va_list args;
  if (m.messages >= m.max_messages) {
    if (m.messages == m.max_messages) printf("rhm_model: further messages suppressed\n");
    m.messages++;
    return;
  }
  m.messages++;
  printf("rhm_model: cycle %lld: ", (long long)m.cycle);
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
}

static int log2_exact(uint32_t value) {
  int bits = 0;
  if (value == 0 || (value & (value - 1)) != 0) return -1;
  while ((1u << bits) != value) bits++;
  return bits;
}

/* Maps */

static uint32_t map_hash(uint32_t key, uint32_t size) {
  uint32_t h = key * 2654435761u;
  h ^= h >> 15;
  return h & (size - 1);
}

static void map_init(map_t *map, uint32_t size) {
  map->slots = (entry_t *)calloc(size, sizeof(entry_t));
  map->size = map->slots ? size : 0;
  map->used = 0;
}

static entry_t *map_find(map_t *map, uint32_t key) {
  uint32_t i;
  if (map->size == 0) return NULL;
  for (i = map_hash(key, map->size);; i = (i + 1) & (map->size - 1)) {
    if (!map->slots[i].used) return NULL;
    if (map->slots[i].key == key) return &map->slots[i];
  }
}

static entry_t *map_insert(map_t *map, uint32_t key);

static void map_grow(map_t *map) {
  map_t bigger;
  uint32_t i;
  map_init(&bigger, map->size * 2);
  if (!bigger.slots) {
    fprintf(stderr, "rhm_model: out of memory\n");
    exit(2);
  }
  for (i = 0; i < map->size; i++) {
    if (map->slots[i].used) *map_insert(&bigger, map->slots[i].key) = map->slots[i];
  }
  free(map->slots);
  *map = bigger;
}

static entry_t *map_insert(map_t *map, uint32_t key) {
  uint32_t i;
  if ((map->used + 1) * 2 > map->size) map_grow(map);
  for (i = map_hash(key, map->size);; i = (i + 1) & (map->size - 1)) {
    if (!map->slots[i].used) break;
    if (map->slots[i].key == key) return &map->slots[i];
  }
  memset(&map->slots[i], 0, sizeof(entry_t));
  map->slots[i].used = 1;
  map->slots[i].key = key;
  map->used++;
  return &map->slots[i];
}

/* Linear probing needs the later entries of a run shifted back on removal */
static void map_remove(map_t *map, entry_t *entry) {
  uint32_t mask = map->size - 1;
  uint32_t hole = (uint32_t)(entry - map->slots);
  uint32_t i = hole;
  for (;;) {
    uint32_t home;
    i = (i + 1) & mask;
    if (!map->slots[i].used) break;
    home = map_hash(map->slots[i].key, map->size);
    if (((i - home) & mask) >= ((i - hole) & mask)) {
      map->slots[hole] = map->slots[i];
      hole = i;
    }
  }
  map->slots[hole].used = 0;
  map->used--;
}

static void map_clear(map_t *map) {
  if (map->slots) memset(map->slots, 0, map->size * sizeof(entry_t));
  map->used = 0;
}

/* Addresses */

static int bank_of(int rank, int bg, int ba) {
  if (rank < 0 || rank >= m.ranks || bg < 0 || bg >= m.bank_groups || ba < 0 ||
      ba >= m.banks_per_group)
    return -1;
  return (rank * m.bank_groups + bg) * m.banks_per_group + ba;
}

static int row_id(int rank, int bg, int ba, int row, uint32_t *id) {
  int bank = bank_of(rank, bg, ba);
  if (!m.ready || bank < 0 || row < 0 || (uint32_t)row >= m.rows) {
    m.config_errors++;
    note("address out of range: rank %d bg %d ba %d row %d", rank, bg, ba, row);
    return -1;
  }
  *id = (uint32_t)bank * m.rows + (uint32_t)row;
  return bank;
}

static void split_id(uint32_t id, int *rank, int *bg, int *ba, int *row) {
  uint32_t bank = id / m.rows;
  *row = (int)(id % m.rows);
  *ba = (int)(bank % (uint32_t)m.banks_per_group);
  *bg = (int)((bank / (uint32_t)m.banks_per_group) % (uint32_t)m.bank_groups);
  *rank = (int)(bank / (uint32_t)m.banks_per_rank);
}

static void swizzle_build(void) {
  int rank;
  for (rank = 0; rank < m.ranks; rank++) {
    uint32_t used = 0;
    uint32_t logical;
    int bit;
    for (bit = 0; bit < m.row_bits; bit++) used |= 1u << m.perm[rank][bit];
    if (used != m.rows - 1) {
      m.config_errors++;
      note("rank %d swizzle is not a permutation, identity used", rank);
      for (bit = 0; bit < m.row_bits; bit++) m.perm[rank][bit] = bit;
    }
    for (logical = 0; logical < m.rows; logical++) {
      uint32_t phys = 0;
      for (bit = 0; bit < m.row_bits; bit++) phys |= ((logical >> m.perm[rank][bit]) & 1u) << bit;
      phys ^= m.xor_mask[rank] & (m.rows - 1);
      m.to_phys[rank][logical] = phys;
      m.to_logical[rank][phys] = logical;
    }
  }
  m.swizzle_dirty = 0;
}

static uint32_t phys_of(int rank, uint32_t row) {
  if (m.swizzle_dirty) swizzle_build();
  return m.to_phys[rank][row];
}

static uint32_t logical_of(int rank, uint32_t phys) {
  if (m.swizzle_dirty) swizzle_build();
  return m.to_logical[rank][phys];
}

/* Thresholds */

static thresholds_t make_thresholds(int t_rh, int slack, int t_g, int n_pro, int blast) {
  thresholds_t t;
  t.t_rh = t_rh;
  t.slack = slack;
  t.t_g = t_g;
  t.n_pro = n_pro;
  t.blast = blast;
  t.t_h = t_rh / 2 - slack;
  if (t.t_h < 2) t.t_h = 2;
  t.t_g_eff = t_g < t.t_h - 1 ? t_g : t.t_h - 1;
  if (t.t_g_eff < 1) t.t_g_eff = 1;
  t.n_pro_eff = n_pro > 0 ? n_pro : t.t_h / 2;
  return t;
}

static void update_limit(void) {
  m.violation_limit = (m.prev_t_rh + m.active.t_rh) / 2;
}

static int device_limit(void) {
  return m.device_threshold > 0 ? m.device_threshold : m.reset_values.t_rh;
}

/* Epochs. Tags are 16 bits, and every tag array is cleared before they wrap. */

static uint16_t tag_now(void) { return (uint16_t)m.epoch; }

static void next_epoch(void) {
  m.epoch++;
  if ((uint16_t)m.epoch == 0) {
    uint32_t id;
    for (id = 0; id < m.total_rows; id++) {
      m.row[id].tag = 0;
      m.row[id].pro_tag = 0;
      m.row[id].hot_tag = 0;
    }
    memset(m.group_tag, 0, m.total_groups * sizeof(uint16_t));
    m.epoch += 2;
  }
}

static void failsafe_clear_seen(void) {
  uint32_t group;
  uint32_t id;
  for (group = 0; group < m.total_groups; group++) m.group_flags[group] &= (uint8_t)~GROUP_SEEN;
  for (id = 0; id < m.total_rows; id++) m.row[id].flags &= (uint8_t)~ROW_SEEN;
  map_clear(&m.careful);
  map_clear(&m.doubtful);
}

static void cancel_due(void) {
  map_clear(&m.dropped);
  m.counter[RHM_MODEL_CNT_CANCELLED] += m.due.used;
  map_clear(&m.due);
  map_clear(&m.doubtful);
}

static int boundary(void) {
  int events = RHM_MODEL_EV_BOUNDARY;
  recent_boundary_t *recent = &m.boundaries[m.boundary_next];
  next_epoch();
  recent->cycle = m.cycle;
  recent->tag = tag_now();
  m.boundary_next = (m.boundary_next + 1) % RECENT_BOUNDARIES;
  m.prev_t_rh = m.active.t_rh;
  if (m.shadow_pending) {
    m.active = m.shadow;
    m.shadow_pending = 0;
  }
  update_limit();
  memset(m.bank_refs, 0, (size_t)m.banks * sizeof(uint32_t));
  m.banks_done = 0;
  m.counter[RHM_MODEL_CNT_EPOCHS]++;
  if (m.failsafe && --m.failsafe_left <= 0) {
    m.failsafe = 0;
    m.failsafe_ended = m.cycle;
    m.failsafe_by_boundary = 1;
    events |= RHM_MODEL_EV_FAILSAFE_END;
  }
  return events;
}

static void enter_failsafe(void) {
  failsafe_clear_seen();
  m.last_drop = m.cycle;
  m.failsafe = 1;
  m.failsafe_left = 2;
  m.counter[RHM_MODEL_CNT_FAILSAFE_ENTRIES]++;
}

/* Tracker */

static int is_table_row(uint32_t row) {
  return row >= m.table_base && row - m.table_base < m.table_rows;
}

/* Exact rows: the table rows and the table's neighbours, the two physical rows
 * on each side of the table's aligned physical block (tracker specification,
 * "Exact rows"). They are counted per row and never in their group. */
static int is_exact_id(uint32_t id) {
  uint32_t row = id % m.rows;
  int rank = (int)(id / m.rows / (uint32_t)m.banks_per_rank);
  uint32_t block;
  uint32_t phys;
  if (is_table_row(row)) return 1;
  if (m.table_rows == 0 || m.table_base >= m.rows) return 0;
  block = phys_of(rank, m.table_base) & ~(m.table_rows - 1);
  phys = phys_of(rank, row);
  return (phys < block && phys + 2 >= block) ||
         (phys >= block + m.table_rows && phys < block + m.table_rows + 2);
}

/* Careful marks of lost entries, keyed by row id for table rows and by
 * total_rows + group for groups. A mark is used by the entry's next ACT, and
 * one with an end (in epoch boundaries) lapses there. */
static uint32_t careful_group_key(uint32_t group) { return m.total_rows + group; }

static int careful_live(const entry_t *mark) {
  return mark->epoch == 0 || (uint32_t)m.counter[RHM_MODEL_CNT_EPOCHS] < mark->epoch;
}

static int take_careful(uint32_t key) {
  entry_t *mark = map_find(&m.careful, key);
  int live;
  if (!mark) return 0;
  live = careful_live(mark);
  map_remove(&m.careful, mark);
  return live;
}

static void row_touch(uint32_t id) {
  if (m.row[id].tag != tag_now()) {
    m.row[id].tag = tag_now();
    m.row[id].true_count = 0;
    m.row[id].flags &= (uint8_t)~(ROW_EST_VALID | ROW_LOST);
  }
}

static void group_touch(uint32_t group) {
  if (m.group_tag[group] != tag_now()) {
    m.group_tag[group] = tag_now();
    m.group_count[group] = 0;
    m.group_flags[group] &= (uint8_t)~GROUP_HOT;
  }
}

static int row_valid(uint32_t id) {
  return m.row[id].tag == tag_now() && (m.row[id].flags & ROW_EST_VALID);
}

static int estimate_of(uint32_t id) {
  uint32_t row = id % m.rows;
  uint32_t group;
  int unseen_value = m.active.t_h - 1;
  if (is_exact_id(id)) {
    if (row_valid(id)) return m.row[id].estimate;
    return (m.failsafe && !(m.row[id].flags & ROW_SEEN)) ? unseen_value : 0;
  }
  group = (id / m.rows) * m.groups_per_bank + (row >> m.group_shift);
  if (m.failsafe && !(m.group_flags[group] & GROUP_SEEN)) {
    int value = row_valid(id) ? m.row[id].estimate : 0;
    return value > unseen_value ? value : unseen_value;
  }
  if (m.group_tag[group] != tag_now()) return 0;
  if (m.group_flags[group] & GROUP_HOT) return row_valid(id) ? m.row[id].estimate : m.active.t_g_eff;
  return m.group_count[group];
}

static void make_hot(uint32_t bank, uint32_t group, int value) {
  uint32_t first = (group - bank * m.groups_per_bank) << m.group_shift;
  uint32_t row;
  m.group_flags[group] |= GROUP_HOT;
  for (row = first; row < first + m.group_rows; row++) {
    uint32_t id = bank * m.rows + row;
    if (is_exact_id(id)) continue;
    row_touch(id);
    if (!(m.row[id].flags & ROW_EST_VALID) || m.row[id].estimate < value) m.row[id].estimate = (uint16_t)value;
    m.row[id].flags |= ROW_EST_VALID;
  }
}

/* A table row is due RHM_MODEL_META_EARLY_ACTS below T_H, and at 1 when T_H
 * is no higher than that, because the metadata requests granted before its due
 * reaches the queue still open it afterwards. Its slack is longer by the
 * difference, so that the row still takes at most slack - 1 ACTs past T_H. */
#define RHM_MODEL_META_EARLY_ACTS 8

static int due_threshold(uint32_t id) {
  int threshold;
  if (!is_table_row(id % m.rows)) return m.active.t_h;
  threshold = m.active.t_h - RHM_MODEL_META_EARLY_ACTS;
  return threshold < 1 ? 1 : threshold;
}

/* Checks on a new count */
static int check_estimate(uint32_t bank, uint32_t id, int estimate) {
  if (estimate >= m.active.n_pro_eff) m.row[id].pro_tag = tag_now();
  if (estimate >= m.row[id].true_count) return 0;
  m.counter[RHM_MODEL_CNT_UNDERESTIMATES]++;
  note("estimate %d below true count %d, bank %u row %u", estimate, m.row[id].true_count, bank,
       id % m.rows);
  return RHM_MODEL_EV_UNDERESTIMATE;
}

static entry_t *insert_due(uint32_t id, int estimate) {
  entry_t *dropped = map_find(&m.dropped, id);
  entry_t *due;
  if (dropped) map_remove(&m.dropped, dropped);
  due = map_insert(&m.due, id);
  due->epoch = m.epoch;
  due->reached = m.epoch;
  due->count = (uint16_t)estimate;
  due->slack = (uint16_t)((m.active.slack > 0 ? m.active.slack : 1) + m.active.t_h - due_threshold(id));
  due->soft = (m.row[id].flags & ROW_LOST) != 0;
  m.counter[RHM_MODEL_CNT_DUE]++;
  return due;
}

static void renew_due(entry_t *due, int estimate) {
  due->renewed = 1;
  due->renew_count = (uint16_t)estimate;
  due->renew_acts = 0;
  due->renew_epoch = m.epoch;
  m.counter[RHM_MODEL_CNT_DUE]++;
}

/* The block counts an ACT in fail-safe mode when the level is high in the
 * cycle the tracker sees it or two cycles later, and the level falls in the
 * cycle after the boundary, three cycles after the completing REF is shown.
 * So the ACTs shown in the two cycles after that REF still count in the
 * mode, in the new epoch. */
static int counts_failsafe(void) {
  return m.failsafe || (m.cycle > m.failsafe_ended && m.cycle - m.failsafe_ended <= 2);
}

/* Aliasing. A tracker scrub pass cut short by the next boundary (LOSS_GCT) in
 * fail-safe mode leaves the seen state, so an entry that no pass has reached
 * since its last ACT two or more epochs ago, in an epoch of the same parity,
 * reads its old count and hot flag (tracker specification, Epoch bit and
 * scrub). That can only raise the block's estimate above ours, so we owe
 * nothing for it, but the row's next mitigation is accepted. When the row is
 * already due, its old slot can be dispatched before the ACT's due event
 * reaches the queue, which then takes a new slot, so the report of the old
 * slot leaves the mark. Which entries a pass reached is not known here, nor
 * which rank's pass was late. */
static void note_alias(uint32_t id, uint16_t last, int seen, const entry_t *due) {
  uint16_t gap = (uint16_t)(tag_now() - last);
  entry_t *mark;
  if (m.late_pass.used == 0 || !seen || last == 0 || gap < 2 || (gap & 1u)) return;
  mark = map_insert(&m.aliased, id);
  mark->epoch = last;
  mark->count = gap;
  mark->dispatched = due != NULL;
}

/* Every pass between the entry's last ACT and the aliasing one was late */
static int alias_possible(uint32_t id) {
  entry_t *mark = map_find(&m.aliased, id);
  uint16_t k;
  if (!mark) return 0;
  for (k = 1; k < mark->count; k++) {
    if (!map_find(&m.late_pass, (uint16_t)(mark->epoch + k))) return 0;
  }
  return 1;
}

/* LOSS_GCT for a pass comes four cycles after the REF that completed its
 * epoch is shown (the stream's input register, two cycles to the boundary,
 * and the report in the next cycle) */
static void mark_late_pass(void) {
  int i;
  for (i = 0; i < RECENT_BOUNDARIES; i++) {
    const recent_boundary_t *recent = &m.boundaries[i];
    if (recent->tag != 0 && recent->cycle < m.cycle && recent->cycle >= m.cycle - 5)
      map_insert(&m.late_pass, (uint16_t)(recent->tag - 1));
  }
}

static int tracker_act(uint32_t bank, uint32_t id) {
  uint32_t row = id % m.rows;
  int estimate;
  int events = 0;
  int renewing = 0;
  entry_t *due;
  row_touch(id);
  due = map_find(&m.due, id);

  /* Exact rows count per row */
  if (is_exact_id(id)) {
    if (!(m.row[id].flags & ROW_EST_VALID)) {
      m.row[id].estimate = 0;
      m.row[id].flags |= ROW_EST_VALID;
    }
    /* The careful case writes near_due + 1 whatever the old count was. The
     * decrement of a job already dispatched went to the old count, so the
     * row is due again once that job is reported. */
    int careful = take_careful(id);
    entry_t *last = map_insert(&m.exact_act, id);
    if (careful || (counts_failsafe() && !(m.row[id].flags & ROW_SEEN))) {
      m.row[id].estimate = (uint16_t)(m.active.t_h - 1);
      if (due && due->dispatched && !due->renewed) renewing = 1;
    } else {
      note_alias(id, (uint16_t)last->epoch, (m.row[id].flags & ROW_SEEN) != 0, due);
    }
    last->epoch = tag_now();
    m.row[id].flags |= ROW_SEEN;
    m.row[id].estimate++;
  } else {
    uint32_t group = bank * m.groups_per_bank + (row >> m.group_shift);
    uint16_t last = m.group_tag[group];
    group_touch(group);
    int careful = take_careful(careful_group_key(group));
    if (careful || (counts_failsafe() && !(m.group_flags[group] & GROUP_SEEN)))
      make_hot(bank, group, m.active.t_h - 1);
    else
      note_alias(id, last, (m.group_flags[group] & GROUP_SEEN) != 0, due);
    m.group_flags[group] |= GROUP_SEEN;
    if (m.group_flags[group] & GROUP_HOT) {
      if (m.row[id].estimate < 0xffffu) m.row[id].estimate++;
      m.row[id].hot_tag = tag_now();
    } else {
      m.group_count[group]++;
      if (m.group_count[group] >= m.active.t_g_eff) make_hot(bank, group, m.group_count[group]);
    }
  }
  if (m.row[id].true_count < 0xffffu) m.row[id].true_count++;
  estimate = estimate_of(id);
  events |= check_estimate(bank, id, estimate);

  /* A due row may take slack - 1 more activations before its mitigation takes effect */
  if (due) {
    /* No due event here, so that the testbench goes on counting the ACTs of
     * the first due until its report */
    if (renewing) {
      renew_due(due, estimate);
    } else if (due->renewed && due->renew_acts < 0xffffu) {
      due->renew_acts++;
    }
    if (estimate >= due_threshold(id)) due->reached = m.epoch;
    due->acts_after++;
    if (due->acts_after >= due->slack && !due->late && !due->soft) {
      due->late = 1;
      m.counter[RHM_MODEL_CNT_LATE]++;
      note("bank %u row %u took %u activations after becoming due", bank, row, due->acts_after);
    }
  } else if (estimate >= due_threshold(id)) {
    insert_due(id, estimate);
    events |= RHM_MODEL_EV_DUE;
  }
  return events;
}

/* The block drops its seen state in the cycle after a loss report and counts
 * an ACT three cycles after the observed stream shows it (the stream's input
 * register, then the tracker's two stages). So an ACT shown in either of the
 * two cycles before the report is counted after the drop, unseen and in
 * fail-safe mode, and takes the careful case, while the model has already
 * counted it. Here each such ACT gets the result that the careful case would
 * have left. ACTs of one rank are two cycles apart, so no entry has two of
 * them. An ACT from before a boundary in between was counted in the old
 * epoch, whose counts are gone, so it leaves its entry seen and its row due
 * at T_H of that epoch. */
#define DROP_LATE_CYCLES 2

static void recount_careful(const recent_act_t *act) {
  uint32_t id = act->id;
  uint32_t row = id % m.rows;
  int estimate;
  int renewing = 0;
  entry_t *due = map_find(&m.due, id);
  entry_t *alias = map_find(&m.aliased, id);
  if (alias) map_remove(&m.aliased, alias);

  if (act->epoch != m.epoch) {
    if (is_exact_id(id)) {
      m.row[id].flags |= ROW_SEEN;
    } else {
      m.group_flags[act->bank * m.groups_per_bank + (row >> m.group_shift)] |= GROUP_SEEN;
    }
    if (!due) {
      due = insert_due(id, m.active.t_h);
      due->epoch = act->epoch;
      due->reached = act->epoch;
    }
    return;
  }

  if (is_exact_id(id)) {
    m.row[id].flags |= ROW_SEEN;
    row_touch(id);
    if (due && due->dispatched && !due->renewed) renewing = 1;
    m.row[id].estimate = (uint16_t)m.active.t_h;
    m.row[id].flags |= ROW_EST_VALID;
  } else {
    uint32_t group = act->bank * m.groups_per_bank + (row >> m.group_shift);
    m.group_flags[group] |= GROUP_SEEN;
    group_touch(group);
    make_hot(act->bank, group, m.active.t_h - 1);
    if (m.row[id].estimate < m.active.t_h) m.row[id].estimate = (uint16_t)m.active.t_h;
    m.row[id].hot_tag = tag_now();
  }

  estimate = estimate_of(id);
  check_estimate(act->bank, id, estimate);
  if (!due) {
    if (estimate >= due_threshold(id)) insert_due(id, estimate);
    return;
  }
  if (renewing) renew_due(due, estimate);
  if (estimate >= due_threshold(id)) due->reached = m.epoch;
}

static void recount_after_drop(void) {
  int i;
  for (i = 0; i < RECENT_ACTS; i++) {
    const recent_act_t *act = &m.recent[(m.recent_next + i) % RECENT_ACTS];
    if (act->epoch != 0 && act->cycle >= m.cycle - DROP_LATE_CYCLES && act->cycle < m.cycle)
      recount_careful(act);
  }
}

/* Device oracle */

static uint16_t *pairs_of(uint32_t bank, uint32_t phys) {
  return &m.pair[((size_t)bank * m.rows + phys) * (size_t)m.slots_per_row];
}

static void restore(uint32_t bank, uint32_t phys) {
  memset(pairs_of(bank, phys), 0, (size_t)m.slots_per_row * sizeof(uint16_t));
}

static void push_flip(uint32_t id) {
  if (m.flip_tail - m.flip_head == m.flip_size) {
    uint32_t size = m.flip_size ? m.flip_size * 2 : 64;
    uint32_t *bigger = (uint32_t *)malloc(size * sizeof(uint32_t));
    uint32_t i;
    if (!bigger) {
      fprintf(stderr, "rhm_model: out of memory\n");
      exit(2);
    }
    for (i = 0; i < m.flip_tail - m.flip_head; i++)
      bigger[i] = m.flips[(m.flip_head + i) % (m.flip_size ? m.flip_size : 1)];
    free(m.flips);
    m.flips = bigger;
    m.flip_tail -= m.flip_head;
    m.flip_head = 0;
    m.flip_size = size;
  }
  m.flips[m.flip_tail % m.flip_size] = id;
  m.flip_tail++;
}

static int oracle_act(int rank, uint32_t bank, uint32_t row) {
  uint32_t phys = phys_of(rank, row);
  int events = 0;
  int distance;
  restore(bank, phys);
  for (distance = -m.radius; distance <= m.radius; distance++) {
    int64_t victim = (int64_t)phys + distance;
    int offset;
    int slot;
    uint16_t *cell;
    uint32_t count;
    if (distance == 0 || victim < 0 || victim >= (int64_t)m.rows) continue;

    /* Slot by the aggressor's offset from the victim */
    offset = -distance;
    slot = offset < 0 ? offset + m.radius : offset + m.radius - 1;
    cell = &pairs_of(bank, (uint32_t)victim)[slot];
    count = (*cell & PAIR_COUNT_MASK) + 1u;
    if (count > PAIR_COUNT_MASK) count = PAIR_COUNT_MASK;
    *cell = (uint16_t)((*cell & ~PAIR_COUNT_MASK) | count);
    if ((int64_t)count > m.counter[RHM_MODEL_CNT_MAX_DISTURB])
      m.counter[RHM_MODEL_CNT_MAX_DISTURB] = count;

    if ((int)count >= m.violation_limit && !(*cell & PAIR_VIOLATED)) {
      *cell |= PAIR_VIOLATED;
      m.counter[RHM_MODEL_CNT_VIOLATIONS]++;
      events |= RHM_MODEL_EV_VIOLATION;
      note("violation: bank %u physical row %lld has %u activations of physical row %u", bank,
           (long long)victim, count, phys);
    }
    if ((int)count >= device_limit() && !(*cell & PAIR_FLIPPED)) {
      *cell |= PAIR_FLIPPED;
      m.counter[RHM_MODEL_CNT_FLIPS]++;
      events |= RHM_MODEL_EV_FLIP;
      push_flip(bank * m.rows + logical_of(rank, (uint32_t)victim));
    }
  }
  return events;
}

/* Rows refreshed by REF n of a window are spread evenly, so a window covers the bank once */
static void device_refresh(uint32_t bank) {
  uint64_t index = m.refresh_index[bank];
  uint64_t first = index * m.rows / (uint64_t)m.refs_per_window;
  uint64_t last = (index + 1) * m.rows / (uint64_t)m.refs_per_window;
  uint64_t k;
  for (k = first; k < last; k++) restore(bank, (uint32_t)((m.refresh_offset[bank] + k) % m.rows));
  m.refresh_index[bank] = (uint32_t)((index + 1) % (uint64_t)m.refs_per_window);
}

/* In fail-safe mode the block counts no REF from a boundary until the
 * row-count cache's scrub pass for it has ended. It counts a REF shown in
 * cycle c in cycle c+1, against its fail-safe level of that cycle, the scrub
 * level of cycle c and its boundaries of cycles c-1 to c+1, which follow the
 * completing REFs of cycles c-4 to c-2. */
static int ref_held(void) {
  long long since = m.cycle - m.completed_cycle;
  int boundary_near = m.completed_cycle >= 0 && since >= 2 && since <= 4;
  return counts_failsafe() && (m.cache_scrub || boundary_near);
}

/* A bank at its target stops counting, and the cycle after the completing REF
 * belongs to neither epoch, so its REFs are lost */
static int count_ref(int rank, uint32_t bank) {
  m.counter[RHM_MODEL_CNT_REFS]++;
  if (m.in_reset || m.self_refresh[rank] || m.cycle == m.completed_cycle + 1) return 0;
  if (ref_held()) return 0;
  if (++m.bank_refs[bank] == (uint32_t)m.refs_per_epoch && ++m.banks_done == m.banks) {
    m.completed_cycle = m.cycle;
    return boundary();
  }
  return 0;
}

/* Setup */

void rhm_model_free(void) {
  int rank;
  for (rank = 0; rank < MAX_RANKS; rank++) {
    free(m.to_phys[rank]);
    free(m.to_logical[rank]);
  }
  free(m.row);
  free(m.group_count);
  free(m.group_tag);
  free(m.group_flags);
  free(m.pair);
  free(m.bank_refs);
  free(m.refresh_offset);
  free(m.refresh_index);
  free(m.due.slots);
  free(m.remap.slots);
  free(m.reverse.slots);
  free(m.slot_epoch.slots);
  free(m.careful.slots);
  free(m.doubtful.slots);
  free(m.dropped.slots);
  free(m.late_pass.slots);
  free(m.exact_act.slots);
  free(m.aliased.slots);
  free(m.flips);
  memset(&m, 0, sizeof(m));
}

int rhm_model_init(int ranks, int bank_groups, int banks_per_group, int rows_per_bank,
                   int group_rows, int refs_per_window, int device_radius, int seed) {
  int rank;
  int bit;
  uint32_t bank;
  uint32_t random_state;
  rhm_model_free();
  m.max_messages = 20;

  /* Geometry checks */
  if (ranks < 1 || ranks > MAX_RANKS || bank_groups < 1 || banks_per_group < 1 ||
      rows_per_bank < 2 || group_rows < 1 || refs_per_window < 1 || device_radius < 1 ||
      device_radius > MAX_RADIUS) {
    printf("rhm_model: bad geometry\n");
    return -1;
  }
  m.row_bits = log2_exact((uint32_t)rows_per_bank);
  m.group_shift = log2_exact((uint32_t)group_rows);
  if (m.row_bits < 1 || m.row_bits > MAX_ROW_BITS || m.group_shift < 0 ||
      group_rows > rows_per_bank) {
    printf("rhm_model: rows per bank and group rows must be powers of two\n");
    return -1;
  }
  m.ranks = ranks;
  m.bank_groups = bank_groups;
  m.banks_per_group = banks_per_group;
  m.banks_per_rank = bank_groups * banks_per_group;
  m.banks = ranks * m.banks_per_rank;
  m.rows = (uint32_t)rows_per_bank;
  m.group_rows = (uint32_t)group_rows;
  m.groups_per_bank = m.rows / m.group_rows;
  m.total_rows = (uint32_t)m.banks * m.rows;
  m.total_groups = (uint32_t)m.banks * m.groups_per_bank;
  m.refs_per_window = refs_per_window;
  m.radius = device_radius;
  m.slots_per_row = 2 * device_radius;
  m.refs_per_epoch = 8192;
  m.table_base = m.rows;
  m.table_rows = 0;

  /* Arrays */
  m.row = (row_state_t *)calloc(m.total_rows, sizeof(row_state_t));
  m.group_count = (uint16_t *)calloc(m.total_groups, sizeof(uint16_t));
  m.group_tag = (uint16_t *)calloc(m.total_groups, sizeof(uint16_t));
  m.group_flags = (uint8_t *)calloc(m.total_groups, sizeof(uint8_t));
  m.pair = (uint16_t *)calloc((size_t)m.total_rows * (size_t)m.slots_per_row, sizeof(uint16_t));
  m.bank_refs = (uint32_t *)calloc((size_t)m.banks, sizeof(uint32_t));
  m.refresh_offset = (uint32_t *)calloc((size_t)m.banks, sizeof(uint32_t));
  m.refresh_index = (uint32_t *)calloc((size_t)m.banks, sizeof(uint32_t));
  for (rank = 0; rank < ranks; rank++) {
    m.to_phys[rank] = (uint32_t *)malloc(m.rows * sizeof(uint32_t));
    m.to_logical[rank] = (uint32_t *)malloc(m.rows * sizeof(uint32_t));
    if (!m.to_phys[rank] || !m.to_logical[rank]) break;
    for (bit = 0; bit < m.row_bits; bit++) m.perm[rank][bit] = bit;
  }
  map_init(&m.due, 1024);
  map_init(&m.remap, 1024);
  map_init(&m.reverse, 1024);
  map_init(&m.slot_epoch, 1024);
  map_init(&m.careful, 1024);
  map_init(&m.doubtful, 1024);
  map_init(&m.dropped, 1024);
  map_init(&m.late_pass, 1024);
  map_init(&m.exact_act, 1024);
  map_init(&m.aliased, 1024);
  if (!m.row || !m.group_count || !m.group_tag || !m.group_flags || !m.pair || !m.bank_refs ||
      !m.refresh_offset || !m.refresh_index || rank < ranks || !m.due.slots || !m.remap.slots ||
      !m.reverse.slots || !m.slot_epoch.slots || !m.careful.slots || !m.doubtful.slots ||
      !m.dropped.slots || !m.late_pass.slots || !m.exact_act.slots || !m.aliased.slots) {
    printf("rhm_model: out of memory\n");
    rhm_model_free();
    return -1;
  }
  m.swizzle_dirty = 1;

  /* Refresh offsets from the seed (xorshift) */
  random_state = (uint32_t)seed * 2654435761u + 0x9e3779b9u;
  for (bank = 0; bank < (uint32_t)m.banks; bank++) {
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    m.refresh_offset[bank] = random_state % m.rows;
  }

  /* Epoch 2 onward, so that zeroed tags never look current or previous */
  m.epoch = 2;
  m.enabled = 1;
  m.enabled_since_reset = 1;
  m.completed_cycle = -2;
  m.failsafe_ended = -16;
  m.slot_fault_bank = -1;
  m.ready = 1;
  rhm_model_set_reset_thresholds(500, 8, 200, 0, 1);
  return 0;
}

void rhm_model_set_table(int table_base, int table_rows) {
  if (!m.ready || table_base < 0 || table_rows < 0) return;
  m.table_base = (uint32_t)table_base;
  m.table_rows = (uint32_t)table_rows;
}

void rhm_model_set_refs_per_epoch(int refs_per_epoch) {
  if (m.ready) m.refs_per_epoch = refs_per_epoch > 0 ? refs_per_epoch : 1;
}

void rhm_model_set_enable(int enabled) {
  m.enabled = enabled != 0;
  m.enable_used = 1;
  if (m.enabled) m.enabled_since_reset = 1;
}

void rhm_model_set_swizzle_bit(int rank, int phys_bit, int logical_bit) {
  if (!m.ready || rank < 0 || rank >= m.ranks || phys_bit < 0 || phys_bit >= m.row_bits ||
      logical_bit < 0 || logical_bit >= m.row_bits) {
    m.config_errors++;
    return;
  }
  m.perm[rank][phys_bit] = logical_bit;
  m.swizzle_dirty = 1;
}

void rhm_model_set_swizzle_xor(int rank, int xor_mask) {
  if (!m.ready || rank < 0 || rank >= m.ranks) return;
  m.xor_mask[rank] = (uint32_t)xor_mask;
  m.swizzle_dirty = 1;
}

/* The bank's next REF starts at phys_row, wherever the bank is in its window */
void rhm_model_set_refresh_offset(int rank, int bg, int ba, int phys_row) {
  int bank = m.ready ? bank_of(rank, bg, ba) : -1;
  uint64_t done;
  if (bank < 0 || phys_row < 0) return;
  done = (uint64_t)m.refresh_index[bank] * m.rows / (uint64_t)m.refs_per_window;
  m.refresh_offset[bank] = (uint32_t)(((uint64_t)phys_row % m.rows + m.rows - done % m.rows) % m.rows);
}

int rhm_model_get_refresh_offset(int rank, int bg, int ba) {
  int bank = m.ready ? bank_of(rank, bg, ba) : -1;
  return bank < 0 ? -1 : (int)m.refresh_offset[bank];
}

void rhm_model_set_device_threshold(int threshold) { m.device_threshold = threshold; }

void rhm_model_set_verbose(int max_messages) { m.max_messages = max_messages; }

void rhm_model_set_cycle(long long cycle) { m.cycle = cycle; }

void rhm_model_set_cache_scrub(int busy) { m.cache_scrub = busy != 0; }

void rhm_model_set_reset_thresholds(int t_rh, int slack, int t_g, int n_pro, int blast) {
  m.reset_values = make_thresholds(t_rh, slack, t_g, n_pro, blast);
  m.active = m.reset_values;
  m.shadow_pending = 0;
  m.prev_t_rh = t_rh;
  update_limit();
}

/* From a reset until the first enable after it, the active thresholds follow
 * the shadow values, so those written before the enable are in force at it */
void rhm_model_set_thresholds(int t_rh, int slack, int t_g, int n_pro, int blast) {
  m.shadow = make_thresholds(t_rh, slack, t_g, n_pro, blast);
  m.shadow_pending = 1;
  if (m.enable_used && !m.enabled_since_reset) {
    m.active = m.shadow;
    m.shadow_pending = 0;
    m.prev_t_rh = m.active.t_rh;
    update_limit();
  }
}

/* Design state changes */

void rhm_model_reset(int asserted) {
  int rank;
  if (!m.ready) return;
  if (asserted) {
    if (!m.in_reset) cancel_due();
    m.in_reset = 1;
    return;
  }
  if (!m.in_reset) cancel_due();
  m.in_reset = 0;
  memset(m.recent, 0, sizeof(m.recent));
  memset(m.boundaries, 0, sizeof(m.boundaries));
  map_clear(&m.aliased);

  /* Everything the design held is gone, so a new epoch starts from zero */
  next_epoch();
  m.prev_t_rh = m.active.t_rh;
  m.active = m.reset_values;
  m.shadow_pending = 0;
  update_limit();
  memset(m.bank_refs, 0, (size_t)m.banks * sizeof(uint32_t));
  m.banks_done = 0;
  for (rank = 0; rank < m.ranks; rank++) m.self_refresh[rank] = 0;
  m.completed_cycle = -2;
  if (m.enable_used) m.enabled = 0;
  m.enabled_since_reset = 0;
  enter_failsafe();
}

/* A slot word with bad parity drops the due rows of its bank (mitigation
 * specification, Slot parity), and a job already dispatched goes on. The
 * counts stay in the tracker, so the next ACT of a dropped row makes it due
 * again. A due event can reach the queue after the bank is cleared and keep
 * its slot, so a later mitigation of a dropped row is accepted. */
static void drop_bank_slots(uint32_t bank) {
  uint32_t *keys;
  uint32_t count = 0;
  uint32_t i;
  keys = (uint32_t *)malloc((m.due.used + 1) * sizeof(uint32_t));
  if (!keys) {
    fprintf(stderr, "rhm_model: out of memory\n");
    exit(2);
  }
  for (i = 0; i < m.due.size; i++) {
    entry_t *due = &m.due.slots[i];
    if (!due->used || due->key / m.rows != bank) continue;
    if (due->dispatched) {
      if (due->renewed) due->slot_lost = 1;
      continue;
    }
    keys[count++] = due->key;
  }
  for (i = 0; i < count; i++) {
    entry_t *due = map_find(&m.due, keys[i]);
    entry_t saved = *due;
    map_remove(&m.due, due);
    *map_insert(&m.dropped, keys[i]) = saved;
    m.counter[RHM_MODEL_CNT_CANCELLED]++;
  }
  free(keys);
}

/* The block counts the two boundaries of a loss from its report in cycle l,
 * and a boundary in cycle l does not count (tracker specification, Fail-safe
 * state). A boundary comes three cycles after its completing REF is shown,
 * so one whose REF was shown in cycle l - 2 or l - 1, which the model has
 * already taken, is the first after the loss. The level falls in the cycle
 * after the boundary, so a mode that the model ended at a REF shown in
 * cycle l - 3 or later is still on in the block in cycle l. */
static int failsafe_on_at_report(void) {
  return m.failsafe || (m.failsafe_by_boundary && m.cycle - m.failsafe_ended <= 3);
}

static int failsafe_boundaries_left(void) { return m.cycle - m.completed_cycle <= 2 ? 1 : 2; }

void rhm_model_slot_fault(int rank, int bg, int ba) {
  int bank = m.ready ? bank_of(rank, bg, ba) : -1;
  if (bank >= 0) m.slot_fault_bank = bank;
}

void rhm_model_failsafe(int cause) {
  if (!m.ready) return;
  if (cause == RHM_MODEL_LOSS_GCT) mark_late_pass();
  if (cause == RHM_MODEL_LOSS_MITQ) {
    if (m.slot_fault_bank >= 0)
      drop_bank_slots((uint32_t)m.slot_fault_bank);
    else
      cancel_due();
    m.slot_fault_bank = -1;
  }
  if (cause == RHM_MODEL_LOSS_EPOCH) {
    memset(m.bank_refs, 0, (size_t)m.banks * sizeof(uint32_t));
    m.banks_done = 0;
  }
  /* A loss while fail-safe is on only extends it, except a cache loss, which
   * drops the seen state again unless the block dropped it in the report's
   * cycle or the two before */
  if (failsafe_on_at_report() &&
      (cause != RHM_MODEL_LOSS_RCC || m.cycle - m.last_drop <= 2)) {
    m.failsafe = 1;
    m.failsafe_left = failsafe_boundaries_left();
    m.counter[RHM_MODEL_CNT_FAILSAFE_ENTRIES]++;
    return;
  }
  enter_failsafe();
  m.failsafe_left = failsafe_boundaries_left();
  recount_after_drop();
}

void rhm_model_end_failsafe(void) {
  m.failsafe = 0;
  m.failsafe_by_boundary = 0;
}

void rhm_model_careful_for(int rank, int bg, int ba, int row, int boundaries) {
  uint32_t id;
  uint32_t key;
  entry_t *mark;
  int bank = row_id(rank, bg, ba, row, &id);
  if (bank < 0) return;
  key = is_exact_id(id)
            ? id
            : careful_group_key((uint32_t)bank * m.groups_per_bank + ((uint32_t)row >> m.group_shift));
  mark = map_insert(&m.careful, key);
  mark->epoch = boundaries > 0 ? (uint32_t)m.counter[RHM_MODEL_CNT_EPOCHS] + (uint32_t)boundaries : 0;
}

void rhm_model_careful(int rank, int bg, int ba, int row) { rhm_model_careful_for(rank, bg, ba, row, 0); }

int rhm_model_careful_pending(void) {
  uint32_t i;
  int pending = 0;
  if (!m.ready) return 0;
  for (i = 0; i < m.careful.size; i++) pending += m.careful.slots[i].used && careful_live(&m.careful.slots[i]);
  return pending;
}

void rhm_model_set_lenient(int on) { m.lenient = on != 0; }

long long rhm_model_tolerated(void) { return m.tolerated; }

void rhm_model_row_lost(int rank, int bg, int ba, int row) {
  uint32_t id;
  int bank = row_id(rank, bg, ba, row, &id);
  int value;
  if (bank < 0) return;
  value = estimate_of(id);
  if (value < m.active.t_h - 1) value = m.active.t_h - 1;
  if (!is_exact_id(id)) {
    uint32_t group = (uint32_t)bank * m.groups_per_bank + ((uint32_t)row >> m.group_shift);
    if (m.group_tag[group] != tag_now() || !(m.group_flags[group] & GROUP_HOT)) return;
  }
  row_touch(id);
  m.row[id].estimate = (uint16_t)value;
  m.row[id].flags |= ROW_EST_VALID | ROW_LOST;
}

/* Observed commands */

int rhm_model_observe(int cmd, int src, int rank, int bg, int ba, int row) {
  int events = 0;
  int bank;
  int i;
  (void)src;
  if (!m.ready) return 0;
  if (rank < 0 || rank >= m.ranks) {
    m.config_errors++;
    note("command %d to rank %d out of range", cmd, rank);
    return 0;
  }

  switch (cmd) {
    case RHM_MODEL_CMD_ACT: {
      uint32_t id;
      bank = row_id(rank, bg, ba, row, &id);
      if (bank < 0) return 0;
      m.counter[RHM_MODEL_CNT_ACTS]++;
      events |= oracle_act(rank, (uint32_t)bank, (uint32_t)row);
      if (!m.in_reset && m.enabled) {
        recent_act_t *act = &m.recent[m.recent_next];
        m.recent_next = (m.recent_next + 1) % RECENT_ACTS;
        act->cycle = m.cycle;
        act->bank = (uint32_t)bank;
        act->id = id;
        act->epoch = m.epoch;
        events |= tracker_act((uint32_t)bank, id);
      }
      break;
    }
    case RHM_MODEL_CMD_REFAB:
      for (i = 0; i < m.banks_per_rank; i++) {
        bank = rank * m.banks_per_rank + i;
        device_refresh((uint32_t)bank);
        events |= count_ref(rank, (uint32_t)bank);
      }
      break;
    case RHM_MODEL_CMD_REFSB:
      if (ba < 0 || ba >= m.banks_per_group) {
        m.config_errors++;
        return 0;
      }
      for (i = 0; i < m.bank_groups; i++) {
        bank = bank_of(rank, i, ba);
        device_refresh((uint32_t)bank);
        events |= count_ref(rank, (uint32_t)bank);
      }
      break;
    case RHM_MODEL_CMD_SRE:
      m.self_refresh[rank] = 1;
      break;
    case RHM_MODEL_CMD_SRX:
      m.self_refresh[rank] = 0;
      break;
    default:
      break;
  }
  return events;
}

void rhm_model_dispatched(int rank, int bg, int ba, int row) {
  uint32_t id;
  entry_t *due;
  if (row_id(rank, bg, ba, row, &id) < 0 || m.in_reset) return;
  due = map_find(&m.due, id);
  if (due && !due->renewed) due->dispatched = 1;
}

int rhm_model_mitigated(int rank, int bg, int ba, int row, int count) {
  uint32_t id;
  int bank = row_id(rank, bg, ba, row, &id);
  entry_t *due;
  entry_t *doubt;
  entry_t *dropped;
  entry_t *alias;
  int aliased = 0;
  int estimate;
  int decrement = 0;
  int outcome;
  if (bank < 0) return RHM_MODEL_MIT_UNEXPECTED;
  if (m.in_reset) {
    m.counter[RHM_MODEL_CNT_UNEXPECTED]++;
    note("mitigation of bank %d row %d reported during reset", bank, row);
    return RHM_MODEL_MIT_UNEXPECTED;
  }
  estimate = estimate_of(id);
  due = map_find(&m.due, id);
  doubt = map_find(&m.doubtful, id);

  /* A decrement taken below on a due event of this epoch that had not yet
   * reached the design's queue was dropped by the design, which then
   * dispatches the row again in this epoch at a count above ours. Give the
   * decrement back first. */
  if (doubt) {
    if (!due && doubt->epoch == m.epoch && count > estimate && row_valid(id)) {
      estimate += doubt->count;
      m.row[id].estimate = (uint16_t)estimate;
    }
    map_remove(&m.doubtful, doubt);
  }

  /* Classify, and mirror the design's decrement where its epoch is known. Without
   * the dispatched count we take off the whole estimate: that can only make the
   * model owe a mitigation later than the design, never raise a false miss. */
  if (due && due->renewed && due->slot_lost) {
    /* The renewal's slot went with its bank. The job of the old count has
     * taken effect and the row's next ACT makes it due again. */
    outcome = RHM_MODEL_MIT_MATCHED;
    m.counter[RHM_MODEL_CNT_MATCHED]++;
    map_remove(&m.due, due);
  } else if (due && due->renewed) {
    /* The row stays due for the careful ACT after the dispatch, with no
     * decrement, and its slack counts from that ACT */
    outcome = RHM_MODEL_MIT_MATCHED;
    m.counter[RHM_MODEL_CNT_MATCHED]++;
    due->epoch = due->renew_epoch;
    due->count = due->renew_count;
    due->acts_after = due->renew_acts;
    due->late = 0;
    due->dispatched = 0;
    due->renewed = 0;
    if (due->acts_after >= due->slack && !due->soft) {
      due->late = 1;
      m.counter[RHM_MODEL_CNT_LATE]++;
      note("bank %d row %d took %u activations after becoming due again", bank, row, due->acts_after);
    }
  } else if (due) {
    outcome = RHM_MODEL_MIT_MATCHED;
    m.counter[RHM_MODEL_CNT_MATCHED]++;
    /* A row due from an earlier epoch that reached T_H again in this one
     * replaced its slot in the design with a count of this epoch, whose
     * decrement the design applies */
    if (due->epoch == m.epoch) {
      decrement = count >= 0 ? count : estimate;
    } else if (due->reached == m.epoch && count > 0) {
      decrement = count;
      doubt = map_insert(&m.doubtful, id);
      doubt->epoch = m.epoch;
      doubt->count = (uint16_t)(count < estimate ? count : estimate);
    }
    map_remove(&m.due, due);
  } else if ((dropped = map_find(&m.dropped, id)) != NULL) {
    outcome = RHM_MODEL_MIT_PROACTIVE;
    m.counter[RHM_MODEL_CNT_PROACTIVE]++;
    if (dropped->epoch == m.epoch)
      decrement = count >= 0 ? count : estimate;
    else if (dropped->reached == m.epoch && count > 0)
      decrement = count;
    map_remove(&m.dropped, dropped);
  } else {
    if ((uint16_t)(tag_now() - m.row[id].pro_tag) <= 1u) {
      outcome = RHM_MODEL_MIT_PROACTIVE;
      m.counter[RHM_MODEL_CNT_PROACTIVE]++;
    } else if (m.row[id].hot_tag != 0 && m.row[id].hot_tag != tag_now()) {
      /* The cache's late report of a hot ACT is due in the ACT's epoch and
       * can wait in the queue for any number of boundaries, so it accounts
       * for one report in any later epoch */
      outcome = RHM_MODEL_MIT_PROACTIVE;
      m.counter[RHM_MODEL_CNT_PROACTIVE]++;
      m.row[id].hot_tag = 0;
    } else if (alias_possible(id)) {
      outcome = RHM_MODEL_MIT_PROACTIVE;
      m.counter[RHM_MODEL_CNT_PROACTIVE]++;
      aliased = 1;
    } else if (m.lenient) {
      outcome = RHM_MODEL_MIT_PROACTIVE;
      m.tolerated++;
    } else {
      outcome = RHM_MODEL_MIT_UNEXPECTED;
      m.counter[RHM_MODEL_CNT_UNEXPECTED]++;
      note("unexpected mitigation of bank %d row %d, estimate %d", bank, row, estimate);
    }
    /* A count above the estimate is taken as one of an older epoch, whose
     * decrement the design drops. A lost row, or any row while lenient, may
     * hold more in the design than here (an RCT line read out of range counts
     * 255), and then the design takes off more than we hold, so we go to zero. */
    if (count < 0 || (count > estimate && ((m.row[id].flags & ROW_LOST) || aliased || m.lenient)))
      decrement = estimate;
    else
      decrement = count <= estimate ? count : 0;
  }
  alias = map_find(&m.aliased, id);
  if (alias && due && alias->dispatched)
    alias->dispatched = 0;
  else if (alias)
    map_remove(&m.aliased, alias);
  if (decrement > estimate) decrement = estimate;
  if (decrement > 0 && row_valid(id)) m.row[id].estimate = (uint16_t)(m.row[id].estimate - decrement);
  row_touch(id);
  m.row[id].true_count = 0;
  m.row[id].flags &= (uint8_t)~ROW_LOST;
  return outcome;
}

int rhm_model_pop_flip(int *rank, int *bg, int *ba, int *row) {
  if (!m.ready || m.flip_head == m.flip_tail) return 0;
  split_id(m.flips[m.flip_head % m.flip_size], rank, bg, ba, row);
  m.flip_head++;
  return 1;
}

/* Queries */

static int64_t error_count(void) {
  return m.counter[RHM_MODEL_CNT_VIOLATIONS] + m.counter[RHM_MODEL_CNT_FLIPS] +
         m.counter[RHM_MODEL_CNT_UNDERESTIMATES] + m.counter[RHM_MODEL_CNT_UNEXPECTED] +
         m.counter[RHM_MODEL_CNT_MISSING] + m.counter[RHM_MODEL_CNT_LATE] +
         m.counter[RHM_MODEL_CNT_REMAP_MISMATCHES] + m.config_errors;
}

long long rhm_model_counter(int id) {
  if (id == RHM_MODEL_CNT_OUTSTANDING) return m.due.used;
  if (id == RHM_MODEL_CNT_ERRORS) return error_count();
  if (id < 0 || id >= RHM_MODEL_NUM_CNT) return -1;
  return m.counter[id];
}

int rhm_model_epoch(void) { return (int)m.counter[RHM_MODEL_CNT_EPOCHS]; }

int rhm_model_failsafe_active(void) { return m.failsafe; }

int rhm_model_t_h(void) { return m.active.t_h; }

int rhm_model_due_threshold(int rank, int bg, int ba, int row) {
  uint32_t id;
  if (row_id(rank, bg, ba, row, &id) < 0) return -1;
  return due_threshold(id);
}

int rhm_model_estimate(int rank, int bg, int ba, int row) {
  uint32_t id;
  if (row_id(rank, bg, ba, row, &id) < 0) return -1;
  return estimate_of(id);
}

int rhm_model_true_count(int rank, int bg, int ba, int row) {
  uint32_t id;
  if (row_id(rank, bg, ba, row, &id) < 0) return -1;
  return m.row[id].tag == tag_now() ? m.row[id].true_count : 0;
}

int rhm_model_is_due(int rank, int bg, int ba, int row) {
  uint32_t id;
  if (row_id(rank, bg, ba, row, &id) < 0) return 0;
  return map_find(&m.due, id) != NULL;
}

int rhm_model_due_slack(int rank, int bg, int ba, int row) {
  uint32_t id;
  entry_t *due;
  if (row_id(rank, bg, ba, row, &id) < 0) return 0;
  due = map_find(&m.due, id);
  return (due && !due->soft) ? due->slack : 0;
}

int rhm_model_disturbance(int rank, int bg, int ba, int row) {
  uint32_t id;
  int bank = row_id(rank, bg, ba, row, &id);
  const uint16_t *cells;
  int highest = 0;
  int slot;
  if (bank < 0) return -1;
  cells = pairs_of((uint32_t)bank, phys_of(rank, (uint32_t)row));
  for (slot = 0; slot < m.slots_per_row; slot++) {
    int count = cells[slot] & PAIR_COUNT_MASK;
    if (count > highest) highest = count;
  }
  return highest;
}

int rhm_model_phys_row(int rank, int row) {
  if (!m.ready || rank < 0 || rank >= m.ranks || row < 0 || (uint32_t)row >= m.rows) return -1;
  return (int)phys_of(rank, (uint32_t)row);
}

int rhm_model_logical_row(int rank, int phys_row) {
  if (!m.ready || rank < 0 || rank >= m.ranks || phys_row < 0 || (uint32_t)phys_row >= m.rows)
    return -1;
  return (int)logical_of(rank, (uint32_t)phys_row);
}

/* Remap table */

static void remap_error(uint32_t id, const char *what) {
  int rank;
  int bg;
  int ba;
  int row;
  split_id(id, &rank, &bg, &ba, &row);
  m.counter[RHM_MODEL_CNT_REMAP_MISMATCHES]++;
  note("move into rank %d bg %d ba %d row %d: %s", rank, bg, ba, row, what);
}

/* Forward entries name a row's location, reverse entries a slot's row. A move
 * into a slot that holds another row, or that took a row earlier in this
 * epoch, would lose data and is an error. */
void rhm_model_remap_move(int rank, int bg, int ba, int row, int to_rank, int to_bg, int to_ba,
                          int to_row) {
  uint32_t id;
  uint32_t to_id;
  uint32_t from_id;
  entry_t *forward;
  entry_t *reverse;
  entry_t *used;
  if (row_id(rank, bg, ba, row, &id) < 0 || row_id(to_rank, to_bg, to_ba, to_row, &to_id) < 0)
    return;
  forward = map_find(&m.remap, id);
  from_id = forward ? forward->value : id;
  if (to_id == from_id) return;

  /* Return home */
  if (to_id == id) {
    map_remove(&m.remap, forward);
    reverse = map_find(&m.reverse, from_id);
    if (reverse) map_remove(&m.reverse, reverse);
    return;
  }

  /* Migration or onward move */
  reverse = map_find(&m.reverse, to_id);
  if (reverse) remap_error(to_id, "slot holds another row");
  used = map_find(&m.slot_epoch, to_id);
  if (used && used->epoch == m.epoch) remap_error(to_id, "slot used twice in one epoch");
  used = map_insert(&m.slot_epoch, to_id);
  used->epoch = m.epoch;
  reverse = map_insert(&m.reverse, to_id);
  reverse->value = id;
  if (from_id != id) {
    reverse = map_find(&m.reverse, from_id);
    if (reverse) map_remove(&m.reverse, reverse);
  }
  map_insert(&m.remap, id)->value = to_id;
}

int rhm_model_remap_occupant(int rank, int bg, int ba, int row, int *home_rank, int *home_bg,
                             int *home_ba, int *home_row) {
  uint32_t id;
  entry_t *reverse;
  *home_rank = rank;
  *home_bg = bg;
  *home_ba = ba;
  *home_row = row;
  if (row_id(rank, bg, ba, row, &id) < 0) return 0;
  reverse = map_find(&m.reverse, id);
  if (!reverse) return 0;
  split_id(reverse->value, home_rank, home_bg, home_ba, home_row);
  return 1;
}

int rhm_model_translate(int rank, int bg, int ba, int row, int *to_rank, int *to_bg, int *to_ba,
                        int *to_row) {
  uint32_t id;
  entry_t *entry;
  *to_rank = rank;
  *to_bg = bg;
  *to_ba = ba;
  *to_row = row;
  if (row_id(rank, bg, ba, row, &id) < 0) return 0;
  entry = map_find(&m.remap, id);
  if (!entry) return 0;
  split_id(entry->value, to_rank, to_bg, to_ba, to_row);
  return 1;
}

int rhm_model_remap_check(int rank, int bg, int ba, int row, int out_rank, int out_bg, int out_ba,
                          int out_row) {
  int want_rank;
  int want_bg;
  int want_ba;
  int want_row;
  rhm_model_translate(rank, bg, ba, row, &want_rank, &want_bg, &want_ba, &want_row);
  if (want_rank == out_rank && want_bg == out_bg && want_ba == out_ba && want_row == out_row)
    return 0;
  m.counter[RHM_MODEL_CNT_REMAP_MISMATCHES]++;
  note("row %d/%d/%d/%d translated to %d/%d/%d/%d, expected %d/%d/%d/%d", rank, bg, ba, row,
       out_rank, out_bg, out_ba, out_row, want_rank, want_bg, want_ba, want_row);
  return 1;
}

/* Pointer tables */

/* Both copies of FPT (one entry per row) and RPT (one per slot) as the front
 * end has performed their writes. An entry is 0 when empty, else the slot or
 * home row id plus 1. A row's location follows its FPT writes, because the
 * block holds the row's requests from before the first FPT write until the
 * release. */
typedef struct {
  int ready;
  int starting;
  int warm;
  int migrations;
  uint32_t quar_base;
  uint32_t slots;
  uint32_t *fpt[2];
  uint32_t *rpt[2];
  uint8_t *was_away;
  uint32_t total_rows;
  int64_t counter[RHM_MODEL_PTR_NUM_CNT];
} ptr_model_t;

static ptr_model_t ptr;

/* The tables belong to the geometry they were set up with */
static int ptr_ok(void) { return ptr.ready && m.ready && ptr.total_rows == m.total_rows; }

static void ptr_error(const char *format, ...) {
  va_list args;
  m.counter[RHM_MODEL_CNT_REMAP_MISMATCHES]++;
  ptr.counter[RHM_MODEL_PTR_CNT_ORDER_ERRORS]++;
  if (m.messages >= m.max_messages) {
    m.messages++;
    return;
  }
  m.messages++;
  printf("rhm_model: cycle %lld: pointer tables: ", (long long)m.cycle);
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
}

static void ptr_free(void) {
  int copy;
  for (copy = 0; copy < 2; copy++) {
    free(ptr.fpt[copy]);
    free(ptr.rpt[copy]);
  }
  free(ptr.was_away);
  memset(&ptr, 0, sizeof(ptr));
}

/* Slot s is in bank s mod banks, row quar_base + s / banks */
static uint32_t slot_id(uint32_t slot) {
  uint32_t banks = (uint32_t)m.banks;
  return (slot % banks) * m.rows + ptr.quar_base + slot / banks;
}

/* Moves the row's location in the remap table, home when to_id is the row */
static void ptr_locate(uint32_t id, uint32_t to_id) {
  int rank, bg, ba, row, to_rank, to_bg, to_ba, to_row;
  split_id(id, &rank, &bg, &ba, &row);
  split_id(to_id, &to_rank, &to_bg, &to_ba, &to_row);
  rhm_model_remap_move(rank, bg, ba, row, to_rank, to_bg, to_ba, to_row);
  if (to_id != id) ptr.was_away[id] = 1;
}

static uint32_t location_of(uint32_t id) {
  entry_t *entry = map_find(&m.remap, id);
  return entry ? entry->value : id;
}

int rhm_model_ptr_setup(int quar_base, int slots) {
  int copy;
  ptr_free();
  if (!m.ready || quar_base < 0 || slots <= 0 || slots % m.banks != 0 ||
      (uint32_t)quar_base + (uint32_t)slots / (uint32_t)m.banks > m.rows) {
    printf("rhm_model: pointer tables: bad geometry\n");
    return -1;
  }
  ptr.quar_base = (uint32_t)quar_base;
  ptr.slots = (uint32_t)slots;
  for (copy = 0; copy < 2; copy++) {
    ptr.fpt[copy] = (uint32_t *)calloc(m.total_rows, sizeof(uint32_t));
    ptr.rpt[copy] = (uint32_t *)calloc(ptr.slots, sizeof(uint32_t));
  }
  ptr.was_away = (uint8_t *)calloc(m.total_rows, 1);
  if (!ptr.fpt[0] || !ptr.fpt[1] || !ptr.rpt[0] || !ptr.rpt[1] || !ptr.was_away) {
    ptr_free();
    return -1;
  }
  ptr.total_rows = m.total_rows;
  ptr.migrations = 1;
  ptr.ready = 1;
  return 0;
}

void rhm_model_set_migrations(int allowed) { ptr.migrations = allowed != 0; }

void rhm_model_ptr_start(int warm) {
  if (!ptr_ok()) return;
  ptr.starting = 1;
  ptr.warm = warm;
}

/* DRAM lost: every entry empty and every row at home */
void rhm_model_ptr_forget(void) {
  uint32_t id;
  int copy;
  if (!ptr_ok()) return;
  for (id = 0; id < m.total_rows; id++) {
    if (location_of(id) != id) ptr_locate(id, id);
  }
  for (copy = 0; copy < 2; copy++) {
    memset(ptr.fpt[copy], 0, m.total_rows * sizeof(uint32_t));
    memset(ptr.rpt[copy], 0, ptr.slots * sizeof(uint32_t));
  }
}

/* The start has ended. A cold start must leave every entry empty. A warm one
 * must leave both copies equal and FPT[X] = S exactly when RPT[S] = X, and
 * every row where its primary FPT entry says. */
int rhm_model_ptr_open(void) {
  int64_t before = ptr.counter[RHM_MODEL_PTR_CNT_ORDER_ERRORS];
  uint32_t id;
  uint32_t slot;
  if (!ptr_ok()) return 0;
  ptr.starting = 0;
  for (id = 0; id < m.total_rows; id++) {
    uint32_t primary = ptr.fpt[0][id];
    uint32_t target;
    if (!ptr.warm) {
      if (primary || ptr.fpt[1][id]) ptr_error("cold start left FPT of row id %u set", id);
      continue;
    }
    if (primary != ptr.fpt[1][id])
      ptr_error("warm start left the FPT copies of row id %u apart (%u, %u)", id, primary,
                ptr.fpt[1][id]);
    if (primary && (ptr.rpt[0][primary - 1] != id + 1 || ptr.rpt[1][primary - 1] != id + 1))
      ptr_error("warm start left FPT of row id %u on slot %u, whose RPT does not name it", id,
                primary - 1);
    target = primary ? slot_id(primary - 1) : id;
    if (location_of(id) != target) ptr_locate(id, target);
  }
  for (slot = 0; slot < ptr.slots; slot++) {
    uint32_t entry = ptr.rpt[0][slot];
    if (!ptr.warm) {
      if (entry || ptr.rpt[1][slot]) ptr_error("cold start left RPT of slot %u set", slot);
      continue;
    }
    if (entry != ptr.rpt[1][slot])
      ptr_error("warm start left the RPT copies of slot %u apart (%u, %u)", slot, entry,
                ptr.rpt[1][slot]);
    if (entry && ptr.fpt[0][entry - 1] != slot + 1)
      ptr_error("warm start left RPT of slot %u naming row id %u, whose FPT does not name it",
                slot, entry - 1);
  }
  if (!ptr.warm) rhm_model_ptr_forget();
  return (int)(ptr.counter[RHM_MODEL_PTR_CNT_ORDER_ERRORS] - before);
}

void rhm_model_fpt_write(int rank, int bg, int ba, int row, int mirror, int valid, int slot) {
  uint32_t id;
  uint32_t entry;
  if (!ptr_ok() || row_id(rank, bg, ba, row, &id) < 0) return;
  mirror = mirror != 0;
  if (valid && (slot < 0 || (uint32_t)slot >= ptr.slots)) {
    /* A cold start owes nothing to the old contents, which its open check
     * finds empty, so a malformed entry before it only reads as empty */
    if (!ptr.starting || ptr.warm) {
      ptr_error("FPT of row %d/%d/%d/%d written with slot %d out of range", rank, bg, ba, row,
                slot);
      return;
    }
    valid = 0;
  }
  entry = valid ? (uint32_t)slot + 1 : 0;
  ptr.counter[RHM_MODEL_PTR_CNT_FPT_WRITES]++;
  ptr.fpt[mirror][id] = entry;
  if (ptr.starting) return;

  if (valid) {
    uint32_t to_id = slot_id((uint32_t)slot);
    uint32_t from_id = location_of(id);
    if (ptr.rpt[0][slot] != id + 1 || ptr.rpt[1][slot] != id + 1)
      ptr_error("FPT of row %d/%d/%d/%d names slot %d before both RPT copies name the row", rank,
                bg, ba, row, slot);
    if (from_id != to_id) {
      if (!ptr.migrations)
        ptr_error("row %d/%d/%d/%d moved to slot %d while migrations are off", rank, bg, ba, row,
                  slot);
      ptr.counter[from_id == id ? RHM_MODEL_PTR_CNT_MIGRATIONS : RHM_MODEL_PTR_CNT_ONWARD]++;
      ptr_locate(id, to_id);
    }
  } else if (location_of(id) != id) {
    ptr.counter[RHM_MODEL_PTR_CNT_RETURNS]++;
    ptr_locate(id, id);
  }
}

void rhm_model_rpt_write(int slot, int mirror, int valid, int home_rank, int home_bg, int home_ba,
                         int home_row) {
  uint32_t id = 0;
  uint32_t old;
  if (!ptr_ok()) return;
  if (slot < 0 || (uint32_t)slot >= ptr.slots) return;
  mirror = mirror != 0;
  if (valid && row_id(home_rank, home_bg, home_ba, home_row, &id) < 0) return;
  if (valid && (uint32_t)home_row >= ptr.quar_base) {
    if (!ptr.starting || ptr.warm) {
      ptr_error("RPT of slot %d names row %d inside the reserved region", slot, home_row);
      return;
    }
    valid = 0;
  }
  old = ptr.rpt[mirror][slot];
  ptr.counter[RHM_MODEL_PTR_CNT_RPT_WRITES]++;
  ptr.rpt[mirror][slot] = valid ? id + 1 : 0;
  if (ptr.starting || !old || old == ptr.rpt[mirror][slot]) return;

  /* The old occupant must have left: neither FPT copy may still name the slot */
  if (ptr.fpt[0][old - 1] == (uint32_t)slot + 1 || ptr.fpt[1][old - 1] == (uint32_t)slot + 1)
    ptr_error("RPT of slot %d changed while FPT of row id %u still names the slot", slot, old - 1);
}

int rhm_model_ptr_was_away(int rank, int bg, int ba, int row) {
  uint32_t id;
  if (!ptr_ok() || row_id(rank, bg, ba, row, &id) < 0) return 0;
  return ptr.was_away[id];
}

long long rhm_model_ptr_counter(int id) {
  if (id < 0 || id >= RHM_MODEL_PTR_NUM_CNT) return -1;
  return ptr.counter[id];
}

/* End of test */

void rhm_model_summary(void) {
  static const char *const names[RHM_MODEL_NUM_CNT] = {
      "activations",        "refreshes",      "epoch boundaries",   "rows due",
      "due outstanding",    "matched",        "proactive",          "unexpected",
      "missing",            "late",           "cancelled by reset", "oracle violations",
      "device flips",       "underestimates", "fail-safe entries",  "highest disturbance",
      "remap mismatches",   "errors",         "lost rows not owed"};
  int id;
  printf("rhm_model: summary\n");
  for (id = 0; id < RHM_MODEL_NUM_CNT; id++)
    printf("rhm_model:   %-20s %lld\n", names[id], (long long)rhm_model_counter(id));
  if (m.config_errors) printf("rhm_model:   %-20s %lld\n", "setup errors", (long long)m.config_errors);
}

int rhm_model_final_check(void) {
  uint32_t i;
  int64_t errors;
  if (!m.ready) {
    printf("rhm_model: final check without init\n");
    return 1;
  }
  /* A row due only because its count was lost may be exact in the design */
  m.counter[RHM_MODEL_CNT_MISSING] = 0;
  m.counter[RHM_MODEL_CNT_EXCUSED] = 0;
  for (i = 0; i < m.due.size; i++) {
    if (m.due.slots[i].used && m.due.slots[i].soft) {
      m.counter[RHM_MODEL_CNT_EXCUSED]++;
    } else if (m.due.slots[i].used) {
      int rank;
      int bg;
      int ba;
      int row;
      m.counter[RHM_MODEL_CNT_MISSING]++;
      split_id(m.due.slots[i].key, &rank, &bg, &ba, &row);
      note("missing mitigation: rank %d bg %d ba %d row %d, due in epoch %u", rank, bg, ba, row,
           m.due.slots[i].epoch);
    }
  }
  rhm_model_summary();
  errors = error_count();
  return errors > 0x7fffffff ? 0x7fffffff : (int)errors;
}
