#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#define DIES 2
#define STREAMS 4
#define MEM_BYTES (1u << 22)
#define MAX_REPORTS 20

enum { RESP_OKAY = 0, RESP_SLVERR = 2, RESP_DECERR = 3 };

/* stream scoreboard */

enum { DAMAGE_NONE = 0, DAMAGE_DATA = 1, DAMAGE_TAG = 2 };

typedef struct packet {
  uint8_t *bytes;
  int len, cap, complete;
  int maybe_lost, truncated, stale;
  long long first_beat;
  int damage, damage_beat, damage_qword;
  struct packet *next;
} packet_t;

typedef struct {
  packet_t *head, *tail;
  packet_t *open;
  int in_packet, offset, detached;
  long long sent_beats, damaged, damage_seen;
  long long sent_packets, recv_packets, recv_beats, aborted, dropped, errors, abandoned, reset_dropped;
} stream_t;

/* memory-mapped scoreboard, indexed by the die of the manager model */

typedef struct txn {
  int id, len, size, burst, attr, is_read, resp, beat, maybe_err, maybe_absent, must_err;
  long long accepted, cut_at, wlast_at, failed_at;
  uint64_t addr, lo, hi;
  uint8_t *expect;  /* read: predicted bytes per beat, 32 each */
  uint32_t *mask;   /* read: compared lanes per beat */
  struct txn *next;
} txn_t;

typedef struct wbeat {
  uint8_t data[32];
  uint32_t strb;
  int last, maybe_lost;
  struct wbeat *next;
} wbeat_t;

typedef struct {
  txn_t *outstanding;            /* registered, response not complete */
  txn_t *far_aw, *far_aw_tail;   /* writes not yet seen at the far port */
  txn_t *far_ar, *far_ar_tail;
  wbeat_t *far_w, *far_w_tail;
  txn_t *open_write;             /* write still taking W beats */
  int open_beat;
  long long writes, reads, b_checked, r_checked, far_checked, far_w_beats, errors, cut, must_cut, failed_err, abandoned;
  long long last_cut, failed_until, failed_latency[2], failed_wait[2], last_b, last_r;
  int failed, failed_wait_id[2];
} mm_t;

static stream_t streams[DIES][STREAMS];
static mm_t mm[DIES];
static uint8_t *memory[DIES];  /* environment memory behind the m_axi port of the die */
static uint8_t *image[DIES];   /* predicted content of the far memory of the manager die */
static uint8_t *known[DIES];
static int loss_window;
static long long total_errors;

/* a cut predicted from the sending die's interrupt: what was started up to lossy_until may be lost */
static long long lossy_until[DIES];
static long long cut_slack;
static int receiver_reset[DIES];

static int report(void) {
  total_errors++;
  return total_errors <= MAX_REPORTS;
}

static uint8_t pattern(uint64_t addr) {
  uint32_t x = (uint32_t)addr * 2654435761u;
  return (uint8_t)((x >> 24) ^ (addr >> 8));
}

void tbm_init(void) {
  int d;
  uint32_t a;
  memset(streams, 0, sizeof(streams));
  memset(mm, 0, sizeof(mm));
  for (d = 0; d < DIES; d++) {
    memory[d] = (uint8_t *)malloc(MEM_BYTES);
    image[d] = (uint8_t *)malloc(MEM_BYTES);
    known[d] = (uint8_t *)malloc(MEM_BYTES);
    for (a = 0; a < MEM_BYTES; a++) memory[d][a] = image[d][a] = pattern(a);
    memset(known[d], 1, MEM_BYTES);
  }
}

/* loss windows */

void tbm_loss_begin(void) {
  int d, c;
  txn_t *t;
  wbeat_t *w;
  loss_window = 1;
  for (d = 0; d < DIES; d++) {
    packet_t *p;
    for (c = 0; c < STREAMS; c++)
      for (p = streams[d][c].head; p; p = p->next) p->maybe_lost = 1;
    for (t = mm[d].outstanding; t; t = t->next) t->maybe_err = 1;
    for (t = mm[d].far_aw; t; t = t->next) t->maybe_absent = 1;
    for (t = mm[d].far_ar; t; t = t->next) t->maybe_absent = 1;
    for (w = mm[d].far_w; w; w = w->next) w->maybe_lost = 1;
  }
}

void tbm_loss_end(void) { loss_window = 0; }

/* a session cut seen on a die at time now. Every stream packet that the die has started, or that is on its
   way to the die, may be lost or end with the abort beat. Every transaction accepted at its subordinate port before now - slack must end with
   SLVERR in every response beat offered after now + slack, and one accepted within slack of the cut may
   end either way. */
void tbm_cut(int die, long long now, long long slack) {
  int c;
  txn_t *t;
  wbeat_t *w;
  packet_t *p;
  cut_slack = slack;
  lossy_until[die] = now + slack;
  for (c = 0; c < STREAMS; c++)
    for (p = streams[die][c].head; p; p = p->next) {
      p->maybe_lost = 1;
      if (receiver_reset[die]) p->stale = 1;
    }
  receiver_reset[die] = 0;
  /* the receiving side of a cut ends the open packet of every channel with the abort beat */
  for (c = 0; c < STREAMS; c++)
    for (p = streams[1 - die][c].head; p; p = p->next) p->maybe_lost = 1;
  mm[die].last_cut = now;
  for (t = mm[die].outstanding; t; t = t->next) {
    if (!t->accepted) continue;
    if (t->accepted < now - slack) {
      if (!t->must_err) mm[die].must_cut++;
      t->must_err = 1;
      t->cut_at = now;
    } else {
      t->maybe_err = 1;
    }
  }
  /* requests of either die still on their way are dropped, and a burst started at the manager port of the
     die is finished with zero strobes */
  for (c = 0; c < DIES; c++) {
    for (t = mm[c].far_aw; t; t = t->next) t->maybe_absent = 1;
    for (t = mm[c].far_ar; t; t = t->next) t->maybe_absent = 1;
    for (w = mm[c].far_w; w; w = w->next) w->maybe_lost = 1;
  }
}

/* while the link of a die is failed, every transaction accepted at its subordinate port ends with SLVERR at
   once; one accepted within the slack after the link leaves the failed state may end either way */
void tbm_axi_failed(int die, int on, long long now) {
  mm[die].failed = on;
  if (!on) mm[die].failed_until = now + cut_slack;
}

/* the last W beat of the oldest write whose data is not complete */
void tbm_axi_wlast(int die, long long now) {
  txn_t *t;
  for (t = mm[die].outstanding; t; t = t->next)
    if (!t->is_read && !t->wlast_at) break;
  if (t) t->wlast_at = now;
}

/* time from a request handshake, or from its last W beat, to its first response offered while failed, not
   counting the time the response channel was busy with earlier responses */
static void failed_latency(int die, txn_t *t, long long started) {
  long long from = t->accepted, busy = t->is_read ? mm[die].last_r : mm[die].last_b;
  if (t->is_read)
    mm[die].last_r = started;
  else
    mm[die].last_b = started;
  if (!t->failed_at) return;
  if (!t->is_read && t->wlast_at > from) from = t->wlast_at;
  /* the whole wait, response channel included, so that a request passed over for others shows */
  if (started - from > mm[die].failed_wait[t->is_read]) {
    mm[die].failed_wait[t->is_read] = started - from;
    mm[die].failed_wait_id[t->is_read] = t->id;
  }
  if (busy > from) from = busy;
  if (started - from > mm[die].failed_latency[t->is_read]) mm[die].failed_latency[t->is_read] = started - from;
  t->failed_at = 0;
}

/* the address handshake of the oldest write or read not yet accepted */
void tbm_axi_accept(int die, int is_read, long long now) {
  txn_t *t;
  for (t = mm[die].outstanding; t; t = t->next)
    if (t->is_read == is_read && !t->accepted) break;
  if (!t) {
    if (report()) printf("Error: die %d: %s accepted that the model did not issue\n", die, is_read ? "AR" : "AW");
    mm[die].errors++;
    return;
  }
  t->accepted = now;
  if (mm[die].failed) {
    txn_t *f;
    wbeat_t *w;
    t->must_err = 1;
    t->cut_at = now - cut_slack;
    t->failed_at = now;
    mm[die].failed_err++;
    for (f = mm[die].far_aw; f; f = f->next) f->maybe_absent = 1;
    for (f = mm[die].far_ar; f; f = f->next) f->maybe_absent = 1;
    for (w = mm[die].far_w; w; w = w->next) w->maybe_lost = 1;
  } else if ((mm[die].last_cut && now <= mm[die].last_cut + cut_slack) || now <= mm[die].failed_until) {
    t->maybe_err = 1;
  }
}

/* streams: die is the sending die on tbm_axis_sent, the receiving die on tbm_axis_recv */

void tbm_axis_sent(int die, int ch, const svBitVecVal *data, int keep, int last, long long now) {
  stream_t *s = &streams[die][ch];
  const uint8_t *bytes = (const uint8_t *)data;
  packet_t *p = s->open;
  int k;

  s->sent_beats++;

  /* the rest of a packet that was cut while the source still sent it is dropped by the adapter */
  if (s->detached) {
    if (last) {
      s->detached = 0;
      s->sent_packets++;
    }
    return;
  }

  /* a packet is queued from its first beat, because the adapter forwards segments before the packet ends */
  if (!p) {
    p = (packet_t *)calloc(1, sizeof(packet_t));
    p->maybe_lost = loss_window || now <= lossy_until[die];
    p->first_beat = s->sent_beats - 1;
    if (s->tail)
      s->tail->next = p;
    else
      s->head = p;
    s->tail = p;
    s->open = p;
  }
  if (p->len + 32 > p->cap) {
    p->cap = p->cap ? 2 * p->cap : 4096;
    p->bytes = (uint8_t *)realloc(p->bytes, p->cap);
  }
  for (k = 0; k < 32; k++)
    if ((uint32_t)keep >> k & 1) p->bytes[p->len++] = bytes[k];
  if (loss_window) p->maybe_lost = 1;
  if (last) {
    p->complete = 1;
    s->open = NULL;
    s->sent_packets++;
  }
}

/* beats are counted from the first one that the source of the die handed over, which is also the order in which
   they are written to the receive buffer of the far die as long as no session was cut */
static packet_t *beat_packet(stream_t *s, long long beat, int *index) {
  packet_t *p;
  for (p = s->head; p; p = p->next) {
    long long beats = (p->len + 31) / 32;
    if (beat >= p->first_beat && beat < p->first_beat + beats) {
      *index = (int)(beat - p->first_beat);
      return p;
    }
  }
  return NULL;
}

int tbm_axis_beat_bytes(int die, int ch, long long beat) {
  int index, n;
  packet_t *p = beat_packet(&streams[die][ch], beat, &index);
  if (!p) return -1;
  n = p->len - 32 * index;
  return n > 32 ? 32 : n;
}

/* an uncorrectable word in the receive buffer: a bad data qword lets the packet run to its end with TUSER on
   its last beat, and a bad tag replaces that beat with the abort beat and drops the rest of the packet */
int tbm_axis_damage(int die, int ch, long long beat, int kind, int qword) {
  stream_t *s = &streams[die][ch];
  int index;
  packet_t *p = beat_packet(s, beat, &index);
  if (!p || p->damage != DAMAGE_NONE || p->maybe_lost) return 0;
  if (s->head == p && s->in_packet && s->offset > 32 * index) return 0;
  p->damage = kind;
  p->damage_beat = index;
  p->damage_qword = qword;
  s->damaged++;
  return 1;
}

/* the source of a die in reset leaves its open packet unfinished */
void tbm_axis_abandon(int die, int ch) {
  stream_t *s = &streams[die][ch];
  packet_t *p = s->open;
  if (!p) return;
  p->complete = 1;
  p->truncated = 1;
  p->maybe_lost = 1;
  s->open = NULL;
  s->abandoned++;
}

static void stream_pop(stream_t *s) {
  packet_t *p = s->head;
  s->head = p->next;
  if (!s->head) s->tail = NULL;
  if (s->open == p) {
    s->open = NULL;
    s->detached = 1;
  }
  free(p->bytes);
  free(p);
  s->in_packet = 0;
  s->offset = 0;
}

static int beat_matches(const packet_t *p, int offset, const uint8_t *bytes) {
  int n = p->len - offset, k;
  if (n > 32) n = 32;
  for (k = 0; k < n; k++)
    if (p->bytes[offset + k] != bytes[k]) return 0;
  return 1;
}

/* the qword whose code took a double error may arrive with any value */
static int damaged_beat_matches(const packet_t *p, int offset, const uint8_t *bytes) {
  int n = p->len - offset, k;
  if (n > 32) n = 32;
  for (k = 0; k < n; k++)
    if (k / 8 != p->damage_qword && p->bytes[offset + k] != bytes[k]) return 0;
  return 1;
}

int tbm_axis_recv(int die, int ch, const svBitVecVal *data, int keep, int last, int user) {
  stream_t *s = &streams[1 - die][ch];
  const uint8_t *bytes = (const uint8_t *)data;
  packet_t *p;
  int n, k, bad = 0, want_last;
  uint32_t want_keep;

  s->recv_beats++;
  p = s->head;
  if (user && p && p->damage == DAMAGE_TAG && s->offset == 32 * p->damage_beat) {
    for (k = 0; k < 32; k++)
      if (bytes[k]) bad = 1;
    if (bad || !last || keep != 0) {
      if (report())
        printf("Error: stream %d to die %d: abort beat for a bad tag with last %d keep %08x%s\n", ch, die, last, keep,
               bad ? " and non-zero TDATA" : "");
      s->errors++;
      bad = 1;
    }
    s->damage_seen++;
    stream_pop(s);
    return bad;
  }
  if (user && !(p && p->damage == DAMAGE_DATA)) {
    if (!s->in_packet || !s->head || !s->head->maybe_lost || !last || keep != 0) {
      if (report())
        printf("Error: stream %d to die %d: TUSER beat (last %d keep %08x) without a loss of an open packet\n", ch,
               die, last, keep);
      s->errors++;
      return 1;
    }
    for (k = 0; k < 32; k++)
      if (bytes[k]) bad = 1;
    if (bad) {
      if (report()) printf("Error: stream %d to die %d: abort beat with non-zero TDATA\n", ch, die);
      s->errors++;
    }
    s->aborted++;
    stream_pop(s);
    return bad;
  }

  if (!s->in_packet) {
    while (s->head && s->head->maybe_lost && !beat_matches(s->head, 0, bytes)) {
      s->dropped++;
      stream_pop(s);
    }
    if (s->head && s->head->stale) {
      if (report())
        printf("Error: stream %d to die %d: a packet of the session before the reset of die %d delivered\n", ch, die,
               die);
      s->errors++;
      return 1;
    }
    if (!s->head) {
      if (report()) printf("Error: stream %d to die %d: beat with no packet outstanding\n", ch, die);
      s->errors++;
      return 1;
    }
    s->in_packet = 1;
    s->offset = 0;
  }

  p = s->head;
  if (p->damage == DAMAGE_TAG && s->offset == 32 * p->damage_beat) {
    if (report())
      printf("Error: stream %d to die %d: packet %lld byte %d: a data beat where the bad tag must end the packet\n", ch,
             die, s->recv_packets, s->offset);
    s->errors++;
    bad = 1;
  }
  n = p->len - s->offset;
  if (n > 32) n = 32;
  if (n < 0) n = 0;
  want_keep = n == 32 ? 0xffffffffu : ((1u << n) - 1);
  want_last = p->complete && !p->truncated && s->offset + 32 >= p->len;
  if (p->damage == DAMAGE_DATA && user != (want_last && last)) {
    if (report())
      printf("Error: stream %d to die %d: packet %lld byte %d with a bad data qword: TUSER %d on a beat with last %d\n",
             ch, die, s->recv_packets, s->offset, user, last);
    s->errors++;
    bad = 1;
  }
  if (n == 0 ||
      !(p->damage == DAMAGE_DATA && s->offset == 32 * p->damage_beat ? damaged_beat_matches(p, s->offset, bytes)
                                                                     : beat_matches(p, s->offset, bytes)) ||
      (uint32_t)keep != want_keep || last != want_last) {
    if (report()) {
      printf("Error: stream %d to die %d: packet %lld (length %d%s) byte %d: keep %08x want %08x, last %d want %d\n",
             ch, die, s->recv_packets, p->len, p->complete ? "" : " so far", s->offset, keep, want_keep, last,
             want_last);
      for (k = 0; k < n; k++)
        if (p->bytes[s->offset + k] != bytes[k]) {
          printf("  first wrong byte %d: got %02x want %02x\n", k, bytes[k], p->bytes[s->offset + k]);
          break;
        }
      /* where the beat comes from, if it belongs to a packet still queued */
      {
        packet_t *q;
        int index = 0, at;
        for (q = s->head; q; q = q->next, index++)
          for (at = 0; at < q->len; at += 32)
            if (beat_matches(q, at, bytes))
              printf("  the beat is byte %d of queued packet %d (length %d%s)\n", at, index, q->len,
                     q->maybe_lost ? ", may be lost" : "");
      }
    }
    s->errors++;
    bad = 1;
  }
  s->offset += 32;
  if (last && p->complete) {
    s->recv_packets++;
    if (p->damage == DAMAGE_DATA) s->damage_seen++;
    stream_pop(s);
  }
  return bad;
}

int tbm_axis_pending(int die, int ch) {
  int n = 0;
  packet_t *p;
  for (p = streams[die][ch].head; p; p = p->next)
    if (!p->maybe_lost) n++;
  return n;
}

/* axi address arithmetic */

static uint64_t beat_address(uint64_t addr, int len, int size, int burst, int beat) {
  uint64_t nbytes = 1ull << size, aligned = addr & ~(nbytes - 1), total, bound;
  if (burst == 0 || beat == 0) return addr;
  if (burst == 2) {
    total = nbytes * (uint64_t)(len + 1);
    bound = addr & ~(total - 1);
    return bound + ((aligned - bound + nbytes * beat) & (total - 1));
  }
  return aligned + nbytes * beat;
}

static uint32_t lane_mask(uint64_t addr, int len, int size, int burst, int beat) {
  uint64_t a = beat_address(addr, len, size, burst, beat), nbytes = 1ull << size;
  int lo = (int)(a & 31), hi = (int)((a & ~(nbytes - 1)) & 31) + (int)nbytes - 1, k;
  uint32_t m = 0;
  for (k = lo; k <= hi; k++) m |= 1u << k;
  return m;
}

int tbm_lanes(long long addr, int len, int size, int burst, int beat) {
  return (int)lane_mask((uint64_t)addr, len, size, burst, beat);
}

int tbm_mem_resp(long long addr) {
  switch ((addr >> 20) & 3) {
    case 1: return RESP_SLVERR;
    case 2: return RESP_DECERR;
    default: return RESP_OKAY;
  }
}

static void txn_range(txn_t *t) {
  uint64_t nbytes = 1ull << t->size, aligned = t->addr & ~(nbytes - 1), total = nbytes * (uint64_t)(t->len + 1);
  if (t->burst == 0) {
    t->lo = t->addr;
    t->hi = aligned + nbytes;
  } else if (t->burst == 2) {
    t->lo = t->addr & ~(total - 1);
    t->hi = t->lo + total;
  } else {
    t->lo = t->addr;
    t->hi = aligned + total;
  }
}

int tbm_axi_conflict(int die, int is_write, long long addr, int len, int size, int burst) {
  txn_t probe, *t;
  memset(&probe, 0, sizeof(probe));
  probe.addr = (uint64_t)addr;
  probe.len = len;
  probe.size = size;
  probe.burst = burst;
  txn_range(&probe);
  for (t = mm[die].outstanding; t; t = t->next)
    if ((is_write || !t->is_read) && probe.lo < t->hi && t->lo < probe.hi) return 1;
  return 0;
}

static txn_t *txn_new(int die, int is_read, int id, long long addr, int len, int size, int burst, int attr) {
  txn_t *t = (txn_t *)calloc(1, sizeof(txn_t)), **link;
  t->attr = attr;
  t->is_read = is_read;
  t->id = id;
  t->addr = (uint64_t)addr;
  t->len = len;
  t->size = size;
  t->burst = burst;
  t->resp = tbm_mem_resp(addr);
  t->maybe_err = loss_window;
  txn_range(t);
  for (link = &mm[die].outstanding; *link; link = &(*link)->next) {
  }
  *link = t;
  return t;
}

static void far_push(txn_t **head, txn_t **tail, txn_t *t) {
  txn_t *c = (txn_t *)malloc(sizeof(txn_t));
  *c = *t;
  c->next = NULL;
  c->expect = NULL;
  c->mask = NULL;
  c->maybe_absent = t->maybe_err;
  if (*tail)
    (*tail)->next = c;
  else
    *head = c;
  *tail = c;
}

void tbm_axi_write(int die, int id, long long addr, int len, int size, int burst, int attr) {
  txn_t *t = txn_new(die, 0, id, addr, len, size, burst, attr);
  far_push(&mm[die].far_aw, &mm[die].far_aw_tail, t);
  mm[die].open_write = t;
  mm[die].open_beat = 0;
  mm[die].writes++;
}

void tbm_axi_wbeat(int die, const svBitVecVal *data, int strb, int last) {
  txn_t *t = mm[die].open_write;
  const uint8_t *bytes = (const uint8_t *)data;
  wbeat_t *w = (wbeat_t *)calloc(1, sizeof(wbeat_t));
  uint64_t a;
  uint32_t lanes;
  int k;
  memcpy(w->data, bytes, 32);
  w->strb = (uint32_t)strb;
  w->last = last;
  w->maybe_lost = loss_window;
  if (mm[die].far_w_tail)
    mm[die].far_w_tail->next = w;
  else
    mm[die].far_w = w;
  mm[die].far_w_tail = w;
  if (!t) return;
  lanes = lane_mask(t->addr, t->len, t->size, t->burst, mm[die].open_beat);
  a = beat_address(t->addr, t->len, t->size, t->burst, mm[die].open_beat) & ~31ull;
  if (t->resp == RESP_OKAY)
    for (k = 0; k < 32; k++)
      if ((lanes & (uint32_t)strb) >> k & 1) image[die][(a + k) & (MEM_BYTES - 1)] = bytes[k];
  mm[die].open_beat++;
  if (last) mm[die].open_write = NULL;
}

void tbm_axi_read(int die, int id, long long addr, int len, int size, int burst, int attr) {
  txn_t *t = txn_new(die, 1, id, addr, len, size, burst, attr);
  int b, k;
  t->expect = (uint8_t *)malloc(32 * (len + 1));
  t->mask = (uint32_t *)malloc(sizeof(uint32_t) * (len + 1));
  for (b = 0; b <= len; b++) {
    uint64_t a = beat_address(t->addr, len, size, burst, b) & ~31ull;
    uint32_t lanes = lane_mask(t->addr, len, size, burst, b);
    for (k = 0; k < 32; k++) {
      uint32_t at = (uint32_t)((a + k) & (MEM_BYTES - 1));
      t->expect[32 * b + k] = image[die][at];
      if (!known[die][at]) lanes &= ~(1u << k);
    }
    t->mask[b] = lanes;
  }
  far_push(&mm[die].far_ar, &mm[die].far_ar_tail, t);
  mm[die].reads++;
}

static txn_t *oldest(int die, int is_read, int id) {
  txn_t *t;
  for (t = mm[die].outstanding; t; t = t->next)
    if (t->is_read == is_read && t->id == id) return t;
  return NULL;
}

static void retire(int die, txn_t *t) {
  txn_t **link;
  for (link = &mm[die].outstanding; *link != t; link = &(*link)->next) {
  }
  *link = t->next;
  free(t->expect);
  free(t->mask);
  free(t);
}

static void forget_write(int die, txn_t *t) {
  uint64_t a;
  for (a = t->lo; a < t->hi; a++) known[die][a & (MEM_BYTES - 1)] = 0;
}

/* a cut transaction must answer SLVERR in every beat offered after the cut and its slack */
static int must_fail(const txn_t *t, long long started) { return t->must_err && started > t->cut_at + cut_slack; }

int tbm_axi_b(int die, int id, int resp, long long started) {
  txn_t *t = oldest(die, 0, id);
  int bad = 0;
  if (!t) {
    if (report()) printf("Error: die %d: B id %d with no write outstanding\n", die, id);
    mm[die].errors++;
    return 1;
  }
  if (must_fail(t, started) && resp != RESP_SLVERR) {
    if (report())
      printf("Error: die %d: B id %d addr %llx resp %d after the cut, want SLVERR\n", die, id,
             (unsigned long long)t->addr, resp);
    mm[die].errors++;
    bad = 1;
  } else if (resp != t->resp) {
    if ((t->maybe_err || t->must_err) && resp == RESP_SLVERR) {
      forget_write(die, t);
      mm[die].cut++;
    } else {
      if (report())
        printf("Error: die %d: B id %d addr %llx resp %d want %d\n", die, id, (unsigned long long)t->addr, resp,
               t->resp);
      mm[die].errors++;
      bad = 1;
    }
  }
  mm[die].b_checked++;
  failed_latency(die, t, started);
  retire(die, t);
  return bad;
}

int tbm_axi_r(int die, int id, const svBitVecVal *data, int resp, int last, long long started) {
  txn_t *t = oldest(die, 1, id);
  const uint8_t *bytes = (const uint8_t *)data;
  int bad = 0, k;
  if (!t) {
    if (report()) printf("Error: die %d: R id %d with no read outstanding\n", die, id);
    mm[die].errors++;
    return 1;
  }
  if (last != (t->beat == t->len)) bad = 1;
  if (must_fail(t, started) && resp != RESP_SLVERR) {
    bad = 1;
  } else if ((t->maybe_err || t->must_err) && resp == RESP_SLVERR) {
    if (last && t->resp != RESP_SLVERR) mm[die].cut++;
  } else {
    if (resp != t->resp) bad = 1;
    for (k = 0; k < 32; k++)
      if ((t->mask[t->beat] >> k & 1) && bytes[k] != t->expect[32 * t->beat + k]) {
        if (!bad && report())
          printf("Error: die %d: R id %d addr %llx beat %d byte %d got %02x want %02x\n", die, id,
                 (unsigned long long)t->addr, t->beat, k, bytes[k], t->expect[32 * t->beat + k]);
        bad = 2;
        break;
      }
  }
  if (bad == 1 && report())
    printf("Error: die %d: R id %d addr %llx len %d beat %d resp %d want %d last %d\n", die, id,
           (unsigned long long)t->addr, t->len, t->beat, resp, t->resp, last);
  if (bad) mm[die].errors++;
  mm[die].r_checked++;
  failed_latency(die, t, started);
  t->beat++;
  if (last || t->beat > t->len) retire(die, t);
  return bad != 0;
}

/* the manager model of a die in reset forgets its transactions, so the bytes of its writes become unknown */
void tbm_axi_reset(int die) {
  txn_t *t;
  wbeat_t *w;
  while ((t = mm[die].outstanding) != NULL) {
    if (!t->is_read) forget_write(die, t);
    mm[die].abandoned++;
    retire(die, t);
  }
  mm[die].open_write = NULL;
  for (t = mm[die].far_aw; t; t = t->next) t->maybe_absent = 1;
  for (t = mm[die].far_ar; t; t = t->next) t->maybe_absent = 1;
  for (w = mm[die].far_w; w; w = w->next) w->maybe_lost = 1;
}

/* a reset of a die in mid-traffic: its own packets are cut, the packets it was receiving are dropped, and what
   the other die sent before its own cut is never delivered */
void tbm_die_reset(int die, long long now, long long slack) {
  int c;
  tbm_axi_reset(die);
  tbm_cut(die, now, slack);
  for (c = 0; c < STREAMS; c++) {
    stream_t *s = &streams[1 - die][c];
    if (s->in_packet && s->head) {
      s->reset_dropped++;
      stream_pop(s);
    }
  }
  receiver_reset[1 - die] = 1;
}

int tbm_axi_outstanding(int die) {
  int n = 0;
  txn_t *t;
  for (t = mm[die].outstanding; t; t = t->next) n++;
  return n;
}

/* far port: die is the die of the m_axi port, the requests came from the other die */

static int far_match(int die, txn_t **head, txn_t **tail, int id, long long addr, int len, int size, int burst,
                     int attr, const char *what) {
  mm_t *m = &mm[1 - die];
  txn_t *t;
  while (*head) {
    t = *head;
    if (t->id == id && t->addr == (uint64_t)addr && t->len == len && t->size == size && t->burst == burst &&
        t->attr == attr)
      break;
    if (!t->maybe_absent) {
      if (report())
        printf("Error: die %d far %s: id %d addr %llx len %d size %d burst %d attr %04x, want id %d addr %llx len %d "
               "size %d burst %d attr %04x\n",
               die, what, id, (unsigned long long)addr, len, size, burst, attr, t->id, (unsigned long long)t->addr,
               t->len, t->size, t->burst, t->attr);
      m->errors++;
      return 1;
    }
    *head = t->next;
    free(t);
  }
  if (!*head) {
    if (report()) printf("Error: die %d far %s: id %d addr %llx not requested\n", die, what, id, (unsigned long long)addr);
    m->errors++;
    return 1;
  }
  t = *head;
  *head = t->next;
  if (!*head) *tail = NULL;
  free(t);
  m->far_checked++;
  return 0;
}

int tbm_mem_aw(int die, int id, long long addr, int len, int size, int burst, int attr) {
  return far_match(die, &mm[1 - die].far_aw, &mm[1 - die].far_aw_tail, id, addr, len, size, burst, attr, "AW");
}

int tbm_mem_ar(int die, int id, long long addr, int len, int size, int burst, int attr) {
  return far_match(die, &mm[1 - die].far_ar, &mm[1 - die].far_ar_tail, id, addr, len, size, burst, attr, "AR");
}

static int same_beat(const wbeat_t *w, const uint8_t *bytes, uint32_t strb) {
  int k;
  if (w->strb != strb) return 0;
  for (k = 0; k < 32; k++)
    if ((strb >> k & 1) && bytes[k] != w->data[k]) return 0;
  return 1;
}

int tbm_mem_w(int die, const svBitVecVal *data, int strb, int last) {
  mm_t *m = &mm[1 - die];
  wbeat_t *w = m->far_w;
  const uint8_t *bytes = (const uint8_t *)data;
  int bad = 0;
  /* beats lost in a cut are skipped, and a burst cut short is finished with zero strobes */
  while (w && w->maybe_lost && strb != 0 && !same_beat(w, bytes, (uint32_t)strb)) {
    m->far_w = w->next;
    if (!m->far_w) m->far_w_tail = NULL;
    free(w);
    w = m->far_w;
  }
  if (!w) {
    if (loss_window && strb == 0) return 0;
    if (report()) printf("Error: die %d far W beat not sent\n", die);
    m->errors++;
    return 1;
  }
  if (!same_beat(w, bytes, (uint32_t)strb) || last != w->last) bad = 1;
  if (bad && w->maybe_lost && strb == 0) bad = 0;
  if (bad) {
    if (report()) printf("Error: die %d far W beat: strb %08x want %08x, last %d want %d\n", die, strb, w->strb, last,
                         w->last);
    m->errors++;
  }
  m->far_w = w->next;
  if (!m->far_w) m->far_w_tail = NULL;
  free(w);
  m->far_checked++;
  m->far_w_beats++;
  return bad;
}

void tbm_mem_write(int die, long long addr, int len, int size, int burst, int beat, const svBitVecVal *data, int strb) {
  uint64_t a = beat_address((uint64_t)addr, len, size, burst, beat) & ~31ull;
  uint32_t lanes = lane_mask((uint64_t)addr, len, size, burst, beat) & (uint32_t)strb;
  const uint8_t *bytes = (const uint8_t *)data;
  int k;
  if (tbm_mem_resp(addr) != RESP_OKAY) return;
  for (k = 0; k < 32; k++)
    if (lanes >> k & 1) memory[die][(a + k) & (MEM_BYTES - 1)] = bytes[k];
}

void tbm_mem_read(int die, long long addr, int len, int size, int burst, int beat, svBitVecVal *data) {
  uint64_t a = beat_address((uint64_t)addr, len, size, burst, beat) & ~31ull;
  uint32_t lanes = lane_mask((uint64_t)addr, len, size, burst, beat);
  uint8_t bytes[32];
  int k;
  for (k = 0; k < 32; k++) bytes[k] = lanes >> k & 1 ? memory[die][(a + k) & (MEM_BYTES - 1)] : (uint8_t)(rand());
  memcpy(data, bytes, 32);
}

/* totals */

long long tbm_stream_count(int die, int ch, int what) {
  stream_t *s = &streams[die][ch];
  switch (what) {
    case 0: return s->sent_packets;
    case 1: return s->recv_packets;
    case 2: return s->errors;
    case 3: return s->aborted;
    case 4: return s->dropped;
    case 6: return s->abandoned;
    case 7: return s->reset_dropped;
    case 8: return s->damaged;
    case 9: return s->damage_seen;
    default: return s->recv_beats;
  }
}

long long tbm_mm_count(int die, int what) {
  mm_t *m = &mm[die];
  switch (what) {
    case 0: return m->writes + m->reads;
    case 1: return m->b_checked + m->r_checked;
    case 2: return m->errors;
    case 4: return m->cut;
    case 5: return m->must_cut;
    case 6: return m->failed_err;
    case 7: return m->abandoned;
    case 8: return m->failed_latency[1];
    case 9: return m->failed_latency[0];
    case 10: return m->r_checked;
    case 11: return m->far_w_beats;
    case 12: return m->b_checked;
    case 13: return m->failed_wait[1];
    case 14: return m->failed_wait[0];
    case 15: return m->failed_wait_id[1];
    case 16: return m->failed_wait_id[0];
    default: return m->far_checked;
  }
}

int tbm_final(void) {
  int d, c, undelivered = 0;
  for (d = 0; d < DIES; d++)
    for (c = 0; c < STREAMS; c++) {
      stream_t *s = &streams[d][c];
      packet_t *p;
      int left = 0;
      for (p = s->head; p; p = p->next)
        if (!p->maybe_lost) left++;
      if (s->in_packet && s->head) {
        if (report()) printf("Error: stream %d die %d to %d: a packet was partly delivered and never ended\n", c, d, 1 - d);
        total_errors++;
      }
      if (s->sent_packets)
        printf("model: stream %d die %d to %d: sent %lld received %lld aborted %lld dropped %lld errors %lld, %d left\n",
               c, d, 1 - d, s->sent_packets, s->recv_packets, s->aborted, s->dropped, s->errors, left);
      undelivered += left;
    }
  for (d = 0; d < DIES; d++)
    if (mm[d].writes + mm[d].reads)
      printf("model: manager die %d: writes %lld reads %lld, B %lld R beats %lld far checks %lld, %lld ended by a cut, "
             "errors %lld, %d outstanding\n",
             d, mm[d].writes, mm[d].reads, mm[d].b_checked, mm[d].r_checked, mm[d].far_checked, mm[d].cut,
             mm[d].errors, tbm_axi_outstanding(d));
  for (d = 0; d < DIES; d++)
    if (mm[d].must_cut + mm[d].failed_err + mm[d].abandoned)
      printf("model: manager die %d: %lld transactions outstanding at a cut, %lld accepted while failed, %lld "
             "dropped by a reset\n",
             d, mm[d].must_cut, mm[d].failed_err, mm[d].abandoned);
  if (undelivered) {
    printf("Error: %d packets were never delivered\n", undelivered);
    total_errors++;
  }
  return (int)total_errors;
}
