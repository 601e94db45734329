#include <stdint.h>
#include <stdio.h>
#include <string.h>
#include <zlib.h>

#include "svdpi.h"

#define DIRS 2
#define PHY_LANES 18
#define LANES 16
#define ALIGN_WORD 0xF628u
#define MARKER_WORD 0xE41Bu
#define LOCK_WORDS 8
#define DESKEW_WINDOW 8
#define LANE_FIFO 16

enum { HUNT, LINK };
enum {
  STAT_GOOD, STAT_BAD, STAT_POISONED, STAT_IDLE, STAT_DATA, STAT_NEW, STAT_REPLAYED, STAT_NAK, STAT_PROTOCOL,
  STAT_TRAININGS, STAT_DESKEW_FAIL, STAT_PAYLOAD_QWORDS, STAT_ACK_ADVANCE, STAT_CREDIT0, STAT_CREDIT1,
  STAT_CREDIT2, STAT_CREDIT3, STAT_NAK_ACK, STAT_LAST_ACK, STAT_CREDIT_COUNT0, STAT_CREDIT_COUNT1,
  STAT_CREDIT_COUNT2, STAT_CREDIT_COUNT3, STAT_COUNT
};

typedef struct {
  uint16_t prev[PHY_LANES];
  int candidate[PHY_LANES], run[PHY_LANES], offset[PHY_LANES], locked[PHY_LANES];
  uint16_t last_word[PHY_LANES];
  int align_run[PHY_LANES];
  int state;
  long long words;
  long long marker_at[PHY_LANES];
  long long first_marker;
  uint16_t fifo[PHY_LANES][LANE_FIFO];
  int fifo_count[PHY_LANES];
  int map[LANES];
  uint32_t scrambler[LANES];
  uint8_t flit[128];
  int beat;
  int last_data_seq;
  int last_ack;
  long long stats[STAT_COUNT];
} wire_t;

static wire_t wires[DIRS];

static uint16_t scramble_word(uint32_t *state) {
  uint16_t w = 0;
  int j;
  for (j = 0; j < 16; j++) {
    uint32_t s = *state, b = (s >> 22 ^ s >> 17) & 1;
    *state = ((s << 1) | b) & 0x7fffff;
    w |= (uint16_t)(b << j);
  }
  return w;
}

static void restart(wire_t *w) {
  int p;
  w->state = HUNT;
  w->first_marker = -1;
  for (p = 0; p < PHY_LANES; p++) {
    w->marker_at[p] = -1;
    w->fifo_count[p] = 0;
  }
  w->beat = 0;
}

void tbw_tx_init(void);

void tbw_init(void) {
  int d;
  tbw_tx_init();
  memset(wires, 0, sizeof(wires));
  for (d = 0; d < DIRS; d++) {
    restart(&wires[d]);
    wires[d].last_data_seq = -1;
  }
}

static void check_flit(wire_t *w, int dir) {
  uint32_t crc = (uint32_t)crc32(0L, w->flit, 124);
  uint32_t got = w->flit[124] | w->flit[125] << 8 | w->flit[126] << 16 | (uint32_t)w->flit[127] << 24;
  uint32_t hdr = w->flit[120] | w->flit[121] << 8 | w->flit[122] << 16 | (uint32_t)w->flit[123] << 24;
  int type = hdr & 3, seq = hdr >> 3 & 0xff, k, zero = 1;
  if (got != crc) {
    w->stats[got == ~crc ? STAT_POISONED : STAT_BAD]++;
    return;
  }
  w->stats[STAT_GOOD]++;
  if (hdr >> 2 & 1) {
    w->stats[STAT_NAK]++;
    w->stats[STAT_NAK_ACK] = hdr >> 11 & 0xff;
  }
  if ((int)(hdr >> 11 & 0xff) != w->last_ack) {
    w->stats[STAT_ACK_ADVANCE]++;
    w->last_ack = hdr >> 11 & 0xff;
    w->stats[STAT_LAST_ACK] = w->last_ack;
  }
  w->stats[STAT_CREDIT0 + (hdr >> 19 & 3)]++;
  w->stats[STAT_CREDIT_COUNT0 + (hdr >> 19 & 3)] = hdr >> 21 & 0xff;
  if (hdr >> 29) w->stats[STAT_PROTOCOL]++;
  if (type == 0) {
    w->stats[STAT_IDLE]++;
    for (k = 0; k < 120; k++)
      if (w->flit[k]) zero = 0;
    if (!zero) {
      w->stats[STAT_PROTOCOL]++;
      if (w->stats[STAT_PROTOCOL] < 5) printf("Error: wire %d: IDLE flit with a non-zero payload\n", dir);
    }
  } else if (type == 1) {
    w->stats[STAT_DATA]++;
    for (k = 0; k < 15; k++) {
      int q, nonzero = 0;
      for (q = 0; q < 8; q++) nonzero |= w->flit[8 * k + q];
      w->stats[STAT_PAYLOAD_QWORDS] += nonzero != 0;
    }
    if (w->last_data_seq < 0 || seq == ((w->last_data_seq + 1) & 0xff)) {
      w->stats[STAT_NEW]++;
      w->last_data_seq = seq;
    } else if (((w->last_data_seq - seq) & 0xff) < 32) {
      w->stats[STAT_REPLAYED]++;
    } else {
      w->stats[STAT_NEW]++;
      w->last_data_seq = seq;
    }
  } else {
    w->stats[STAT_PROTOCOL]++;
  }
}

static void take_beat(wire_t *w, int dir) {
  int i;
  for (i = 0; i < LANES; i++) {
    int p = w->map[i];
    uint16_t word = w->fifo[p][0] ^ scramble_word(&w->scrambler[i]);
    memmove(&w->fifo[p][0], &w->fifo[p][1], sizeof(uint16_t) * (LANE_FIFO - 1));
    w->fifo_count[p]--;
    w->flit[32 * w->beat + 2 * i] = (uint8_t)word;
    w->flit[32 * w->beat + 2 * i + 1] = (uint8_t)(word >> 8);
  }
  if (++w->beat == 4) {
    check_flit(w, dir);
    w->beat = 0;
  }
}

static void deskew(wire_t *w) {
  int p, i = 0;
  for (p = 0; p < PHY_LANES; p++)
    if (w->marker_at[p] >= 0 && i < LANES) w->map[i++] = p;
  if (i < LANES) {
    w->stats[STAT_DESKEW_FAIL]++;
    restart(w);
    return;
  }
  for (i = 0; i < LANES; i++) w->scrambler[i] = 0x7fffffu ^ ((uint32_t)i << 4);
  w->state = LINK;
  w->beat = 0;
  w->last_data_seq = -1;
  w->last_ack = 255;
  w->stats[STAT_LAST_ACK] = 255;
  /* no credit report yet in this flit stream */
  for (i = 0; i < 4; i++) w->stats[STAT_CREDIT_COUNT0 + i] = -1;
  w->stats[STAT_TRAININGS]++;
}

void tbw_word(int dir, int valid, const svBitVecVal *data) {
  wire_t *w = &wires[dir];
  int p, o, aligning = 0;
  if (!valid) return;
  w->words++;

  for (p = 0; p < PHY_LANES; p++) {
    uint16_t raw = (uint16_t)(data[p / 2] >> (16 * (p % 2)));
    uint32_t window = (uint32_t)raw << 16 | w->prev[p];
    int match = -1;
    uint16_t word;
    w->prev[p] = raw;
    for (o = 0; o < 16; o++)
      if ((uint16_t)(window >> o) == ALIGN_WORD) match = o;
    if (match >= 0 && match == w->candidate[p]) {
      if (++w->run[p] >= LOCK_WORDS && (!w->locked[p] || w->offset[p] != match)) {
        w->locked[p] = 1;
        w->offset[p] = match;
      }
    } else {
      w->candidate[p] = match;
      w->run[p] = match >= 0;
    }
    if (!w->locked[p]) continue;

    word = (uint16_t)(window >> w->offset[p]);
    w->align_run[p] = word == ALIGN_WORD ? w->align_run[p] + 1 : 0;
    if (w->align_run[p] >= 4) aligning++;

    if (w->state == HUNT) {
      if (w->marker_at[p] < 0 && word == MARKER_WORD && w->last_word[p] == ALIGN_WORD) {
        w->marker_at[p] = w->words;
        if (w->first_marker < 0) w->first_marker = w->words;
      } else if (w->marker_at[p] >= 0 && w->fifo_count[p] < LANE_FIFO) {
        w->fifo[p][w->fifo_count[p]++] = word;
      }
    } else if (w->fifo_count[p] < LANE_FIFO) {
      w->fifo[p][w->fifo_count[p]++] = word;
    }
    w->last_word[p] = word;
  }

  if (w->state == HUNT && w->first_marker >= 0 && w->words - w->first_marker >= DESKEW_WINDOW) deskew(w);

  if (w->state == LINK) {
    int ready = 1, i;
    if (aligning >= LANES / 2) {
      restart(w);
      return;
    }
    for (i = 0; i < LANES; i++)
      if (w->fifo_count[w->map[i]] == 0) ready = 0;
    if (ready) take_beat(w, dir);
  }
}

long long tbw_stat(int dir, int what) { return what < STAT_COUNT ? wires[dir].stats[what] : 0; }

void tbw_report(int dir) {
  wire_t *w = &wires[dir];
  long long flits = w->stats[STAT_GOOD] + w->stats[STAT_BAD] + w->stats[STAT_POISONED];
  printf("wire %d: trainings %lld, flits good %lld bad %lld inverted %lld, idle %lld data %lld (new %lld replayed "
         "%lld), naks %lld, protocol errors %lld, deskew failures %lld\n",
         dir, w->stats[STAT_TRAININGS], w->stats[STAT_GOOD], w->stats[STAT_BAD], w->stats[STAT_POISONED],
         w->stats[STAT_IDLE], w->stats[STAT_DATA], w->stats[STAT_NEW], w->stats[STAT_REPLAYED], w->stats[STAT_NAK],
         w->stats[STAT_PROTOCOL], w->stats[STAT_DESKEW_FAIL]);
  printf("wire %d: non-zero payload qwords %.2f%% of the flit bytes, %lld acknowledge advances, credit reports "
         "%lld %lld %lld %lld\n",
         dir, flits ? 100.0 * 8 * w->stats[STAT_PAYLOAD_QWORDS] / (128.0 * flits) : 0.0, w->stats[STAT_ACK_ADVANCE],
         w->stats[STAT_CREDIT0], w->stats[STAT_CREDIT1], w->stats[STAT_CREDIT2], w->stats[STAT_CREDIT3]);
}

/* transmit side: the words a die sends, before the phy faults, so that one chosen flit can be corrupted */

enum {
  TX_FLITS, TX_DATA, TX_NEW, TX_REPLAYED, TX_REPLAYS, TX_RESTARTS, TX_INVERTED, TX_BAD, TX_SEQ_ERRORS,
  TX_CORRUPTED, TX_NEWEST, TX_TRAININGS, TX_SESSIONS, TX_FIRST_SEQ, TX_REPLAY_START, TX_LAST_SEQ, TX_CORRUPTED_SEQ,
  TX_COUNT
};
enum { TARGET_NONE, TARGET_NEW, TARGET_REPLAYED, TARGET_NAK, TARGET_IDLE, TARGET_AFTER_NAK };

typedef struct {
  int state;
  uint16_t prev[PHY_LANES];
  int align_run;
  int map[LANES];
  uint32_t scrambler[LANES];
  uint8_t flit[128];
  int beat;
  int newest, last_seq, in_replay, replay_index, first_data, cut, broken;
  int target, target_seq, target_index, nak_before;
  long long slot_written[32];
  long long stats[TX_COUNT];
} tx_t;

static tx_t txs[DIRS];

void tbw_tx_init(void) {
  int d;
  memset(txs, 0, sizeof(txs));
  for (d = 0; d < DIRS; d++) {
    txs[d].newest = -1;
    txs[d].stats[TX_NEWEST] = -1;
    txs[d].stats[TX_FIRST_SEQ] = -1;
  }
}

/* the session of the sending die was cut, so sequence numbers restart at the next training */
void tbw_cut(int dir) { txs[dir].cut = 1; }

void tbw_target(int dir, int kind, int seq, int index) {
  txs[dir].target = kind;
  txs[dir].target_seq = seq;
  txs[dir].target_index = index;
}

long long tbw_tx_stat(int dir, int what) { return what < TX_COUNT ? txs[dir].stats[what] : 0; }

/* flit count at which the newest flit stored in the replay slot was sent */
long long tbw_tx_slot(int dir, int slot) { return txs[dir].slot_written[slot & 31]; }

/* returns 1 when the flit that ends in this beat is to be corrupted */
static int tx_flit(tx_t *t) {
  uint32_t crc = (uint32_t)crc32(0L, t->flit, 124);
  uint32_t got = t->flit[124] | t->flit[125] << 8 | t->flit[126] << 16 | (uint32_t)t->flit[127] << 24;
  uint32_t hdr = t->flit[120] | t->flit[121] << 8 | t->flit[122] << 16 | (uint32_t)t->flit[123] << 24;
  int type = hdr & 3, seq = hdr >> 3 & 0xff, replayed = 0, hit = 0;
  t->stats[TX_FLITS]++;
  if (got != crc) {
    t->stats[got == ~crc ? TX_INVERTED : TX_BAD]++;
    return 0;
  }
  if (type == 1) {
    t->stats[TX_DATA]++;
    if (t->first_data) {
      t->first_data = 0;
      t->stats[TX_FIRST_SEQ] = seq;
      /* a session that no test announced: sequence 0 where no replay or next flit could be */
      if (t->newest >= 0 && seq == 0 && ((t->newest - seq) & 0xff) >= 32 && seq != ((t->newest + 1) & 0xff))
        t->newest = -1;
      if (t->newest < 0) t->stats[TX_SESSIONS]++;
    }
    if (t->newest < 0 ? seq == 0 : seq == ((t->newest + 1) & 0xff)) {
      t->stats[TX_NEW]++;
      t->newest = seq;
      t->stats[TX_NEWEST] = seq;
      t->in_replay = 0;
      t->slot_written[seq & 31] = t->stats[TX_FLITS];
    } else if (t->newest >= 0 && ((t->newest - seq) & 0xff) < 32) {
      t->stats[TX_REPLAYED]++;
      replayed = 1;
      if (!t->in_replay || seq != ((t->last_seq + 1) & 0xff)) {
        if (t->in_replay) t->stats[TX_RESTARTS]++;
        t->stats[TX_REPLAYS]++;
        t->stats[TX_REPLAY_START] = seq;
        t->replay_index = 0;
      } else {
        t->replay_index++;
      }
      t->in_replay = seq != t->newest;
    } else {
      t->stats[TX_SEQ_ERRORS]++;
      /* a note, not an error line: the test compares the count with what its faults allow */
      if (t->stats[TX_SEQ_ERRORS] < 5) printf("transmit side: DATA flit %d after newest %d\n", seq, t->newest);
    }
    t->last_seq = seq;
    t->stats[TX_LAST_SEQ] = seq;
    if (t->target == TARGET_NEW && !replayed && seq == t->target_seq) hit = 1;
    if (t->target == TARGET_REPLAYED && replayed && t->replay_index == t->target_index) hit = 1;
  }
  if (t->target == TARGET_NAK && (hdr >> 2 & 1)) hit = 1;
  /* the flit after a NAK, so that the first acknowledge the peer takes after the NAK covers one flit more */
  if (t->target == TARGET_AFTER_NAK && t->nak_before) hit = 1;
  t->nak_before = hdr >> 2 & 1;
  /* an IDLE flit sent after new DATA flits and outside a replay, whose seq names the newest flit */
  if (t->target == TARGET_IDLE && type == 0 && t->newest >= 0 && !t->in_replay && seq == t->newest) hit = 1;
  if (hit) {
    t->target = TARGET_NONE;
    t->stats[TX_CORRUPTED]++;
    t->stats[TX_CORRUPTED_SEQ] = seq;
  }
  return hit;
}

void tbw_tx_word(int dir, const svBitVecVal *data, svBitVecVal *flip) {
  tx_t *t = &txs[dir];
  uint16_t word[PHY_LANES];
  int p, i, markers = 0, aligns = 0;
  for (p = 0; p < PHY_LANES; p++) word[p] = (uint16_t)(data[p / 2] >> (16 * (p % 2)));
  memset(flip, 0, 4 * ((PHY_LANES * 16 + 31) / 32));

  for (p = 0; p < PHY_LANES; p++) {
    aligns += word[p] == ALIGN_WORD;
    markers += word[p] == MARKER_WORD && t->prev[p] == ALIGN_WORD;
  }
  /* a flit cut short by a training or a reset of the sending die is no flit */
  if (t->state == LINK) {
    t->align_run = aligns >= 12 ? t->align_run + 1 : 0;
    if (aligns >= 12) t->broken = 1;
    if (t->align_run >= 4) t->state = HUNT;
  }
  if (t->state == HUNT) {
    if (markers >= LANES) {
      i = 0;
      for (p = 0; p < PHY_LANES; p++)
        if (word[p] == MARKER_WORD && t->prev[p] == ALIGN_WORD && i < LANES) t->map[i++] = p;
      for (i = 0; i < LANES; i++) t->scrambler[i] = 0x7fffffu ^ ((uint32_t)i << 4);
      t->state = LINK;
      t->beat = 0;
      t->align_run = 0;
      t->first_data = 1;
      t->in_replay = 0;
      t->broken = 0;
      t->nak_before = 0;
      t->stats[TX_TRAININGS]++;
      if (t->cut) {
        t->cut = 0;
        t->newest = -1;
        t->stats[TX_NEWEST] = -1;
      }
    }
  } else {
    for (i = 0; i < LANES; i++) {
      uint16_t plain = word[t->map[i]] ^ scramble_word(&t->scrambler[i]);
      t->flit[32 * t->beat + 2 * i] = (uint8_t)plain;
      t->flit[32 * t->beat + 2 * i + 1] = (uint8_t)(plain >> 8);
    }
    if (++t->beat == 4) {
      t->beat = 0;
      /* one bit of the CRC, which logical lane 15 carries in the last beat */
      if (t->broken) {
        t->broken = 0;
      } else if (tx_flit(t)) {
        p = t->map[LANES - 1];
        flip[p / 2] |= 1u << (16 * (p % 2) + 15);
      }
    }
  }
  for (p = 0; p < PHY_LANES; p++) t->prev[p] = word[p];
}

void tbw_tx_report(int dir) {
  tx_t *t = &txs[dir];
  printf("transmit %d: trainings %lld, sessions %lld, flits %lld, data %lld (new %lld replayed %lld), replays %lld, "
         "restarted %lld, inverted %lld, corrupted here %lld\n",
         dir, t->stats[TX_TRAININGS], t->stats[TX_SESSIONS], t->stats[TX_FLITS], t->stats[TX_DATA], t->stats[TX_NEW],
         t->stats[TX_REPLAYED], t->stats[TX_REPLAYS], t->stats[TX_RESTARTS], t->stats[TX_INVERTED],
         t->stats[TX_CORRUPTED]);
}
