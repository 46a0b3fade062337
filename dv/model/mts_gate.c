/* Gate compliance checker: open windows from the programmed schedules, times in ns */
#include <stdint.h>
#include <string.h>

#include "mts_model.h"

#define SCHEDULES 4
#define NEVER INT64_MAX

struct schedule {
  int64_t start;
  int64_t base;
  int64_t cycle;
  int64_t extension;
  int length;
  int gates[MTS_GCL_ENTRIES];
  int op[MTS_GCL_ENTRIES];
  int64_t interval[MTS_GCL_ENTRIES];
};

/* Each port runs its schedules in order of their start time, all gates open before the first. */
static struct schedule schedules[MTS_MAX_PORTS][SCHEDULES];
static int schedule_count[MTS_MAX_PORTS];
static struct schedule admin[MTS_MAX_PORTS];

void mts_gate_clear(void) {
  memset(schedules, 0, sizeof schedules);
  memset(schedule_count, 0, sizeof schedule_count);
  memset(admin, 0, sizeof admin);
}

void mts_gate_entry(int port, int index, int gates, long long interval) {
  admin[port].gates[index] = gates & 0xff;
  admin[port].op[index] = 0;
  admin[port].interval[index] = interval;
}

/* Entry operation: 0 SetGateStates, 1 Set-And-Hold-MAC, 2 Set-And-Release-MAC, 3 as 0 */
void mts_gate_entry_op(int port, int index, int op) { admin[port].op[index] = op & 3; }

void mts_gate_admin(int port, long long base, long long cycle, int length) {
  admin[port].base = base;
  admin[port].cycle = cycle;
  admin[port].extension = 0;
  admin[port].length = length;
}

/* AdminCycleTimeExtension, after mts_gate_admin, which clears it */
void mts_gate_extension(int port, long long extension) { admin[port].extension = extension; }

/* The admin schedule becomes operational at the given change time. */
void mts_gate_activate(int port, long long change_time) {
  if (schedule_count[port] == SCHEDULES) {
    memmove(schedules[port], schedules[port] + 1, sizeof(struct schedule) * (SCHEDULES - 1));
    schedule_count[port]--;
  }
  struct schedule *next = &schedules[port][schedule_count[port]++];
  *next = admin[port];
  next->start = change_time;
}

/* Change time for a base time in the past: the first cycle start after the earliest time. */
long long mts_gate_change_time(long long base, long long cycle, long long earliest) {
  if (base >= earliest || cycle <= 0) return base;
  long long cycles = (earliest - base + cycle - 1) / cycle;
  return base + cycles * cycle;
}

static const struct schedule *schedule_at(int port, int64_t time, int64_t *until) {
  const struct schedule *found = NULL;
  *until = NEVER;
  for (int i = 0; i < schedule_count[port]; i++) {
    if (schedules[port][i].start <= time) {
      found = &schedules[port][i];
      *until = NEVER;
    } else if (*until == NEVER) {
      *until = schedules[port][i].start;
    }
  }
  return found;
}

/*
 * Cycle that holds a time. A list that a later change replaces ends its last cycle at the change
 * time: that is the first cycle start S with change <= S + cycle + extension, so the cycle is cut
 * short or extended. The change is taken to be pending before that cycle starts.
 */
static void cycle_of(const struct schedule *list, int64_t time, int64_t until, int64_t *start,
                     int64_t *end) {
  int64_t cycle = list->cycle;
  if (time < list->base)
    *start = list->base - ((list->base - time + cycle - 1) / cycle) * cycle;
  else
    *start = list->base + ((time - list->base) / cycle) * cycle;
  *end = *start + cycle;
  if (until == NEVER) return;

  int64_t earliest = until - cycle - list->extension;
  int64_t last;
  if (earliest <= list->base)
    last = list->base - ((list->base - earliest) / cycle) * cycle;
  else
    last = list->base + ((earliest - list->base + cycle - 1) / cycle) * cycle;
  if (last < list->start) last = list->start;
  if (time >= last) {
    *start = last;
    *end = until;
  }
}

/*
 * Gate state of one class at a time and the next time after it at which the schedule
 * may change that state (an entry boundary, a cycle start or a schedule change).
 */
static int gate_at(int port, int traffic_class, int64_t time, int64_t *boundary) {
  int64_t until;
  const struct schedule *active = schedule_at(port, time, &until);
  if (!active || active->cycle <= 0 || active->length <= 0) {
    *boundary = until;
    return 1;
  }

  int64_t cycle_start;
  int64_t cycle_end;
  cycle_of(active, time, until, &cycle_start, &cycle_end);
  int64_t position = cycle_start;
  int gates = active->gates[active->length - 1];
  int64_t entry_end = cycle_end;
  for (int i = 0; i < active->length; i++) {
    int64_t end = position + active->interval[i];
    if (end > cycle_end) end = cycle_end;
    if (time < end) {
      gates = active->gates[i];
      entry_end = end;
      break;
    }
    position = end;
    if (position >= cycle_end) break;
  }
  /* A list shorter than the cycle holds its last entry until the cycle ends. */
  *boundary = entry_end < until ? entry_end : until;
  return gates >> traffic_class & 1;
}

/* End of the open run that contains the time, or the time itself when closed. */
static int64_t close_time(int port, int traffic_class, int64_t time, int64_t horizon) {
  int64_t boundary;
  if (!gate_at(port, traffic_class, time, &boundary)) return time;
  while (boundary != NEVER && boundary < horizon) {
    int64_t next;
    if (!gate_at(port, traffic_class, boundary, &next)) return boundary;
    boundary = next;
  }
  return horizon;
}

int mts_gate_open(int port, int traffic_class, long long time) {
  int64_t boundary;
  return gate_at(port, traffic_class, time, &boundary);
}

long long mts_gate_close(int port, int traffic_class, long long time, long long horizon) {
  return close_time(port, traffic_class, time, time + horizon);
}

/*
 * Compliance of one frame on the wire: starts while its class is open and the whole wire time
 * (frame, preamble and IFG) plus the guard margin ends no later than the close. 0 when compliant.
 */
int mts_gate_check(int port, int traffic_class, long long start, long long wire, long long guard,
                   long long slack) {
  int64_t boundary;
  if (!gate_at(port, traffic_class, start, &boundary)) return 1;
  int64_t need = wire + guard;
  int64_t close = close_time(port, traffic_class, start, start + need + 1);
  if (start + need > close + slack) return 2;
  return 0;
}

/* Entry running at a time: its index, start and end; -1 without a running list */
static int entry_at(int port, int64_t time, const struct schedule **running, int64_t *start, int64_t *end) {
  int64_t until;
  const struct schedule *active = schedule_at(port, time, &until);
  *running = active;
  *start = time;
  *end = until;
  if (!active || active->cycle <= 0 || active->length <= 0) return -1;
  int64_t cycle_start;
  int64_t cycle_end;
  cycle_of(active, time, until, &cycle_start, &cycle_end);
  int64_t position = cycle_start;
  int index = active->length - 1;
  *start = position;
  *end = cycle_end;
  for (int i = 0; i < active->length; i++) {
    int64_t entry_end = position + active->interval[i];
    if (entry_end > cycle_end) entry_end = cycle_end;
    if (time < entry_end) {
      index = i;
      *start = position;
      *end = entry_end;
      break;
    }
    position = entry_end;
    if (position >= cycle_end) {
      *start = position;
      break;
    }
  }
  if (until < *end) *end = until;
  return index;
}

/* Entries that the cycle time cuts off take no part in the hold */
static int entries_in_cycle(const struct schedule *list) {
  int64_t position = 0;
  for (int i = 0; i < list->length; i++) {
    if (position >= list->cycle) return i;
    position += list->interval[i];
  }
  return list->length;
}

static int hold_of_entry(const struct schedule *list, int index) {
  int count = entries_in_cycle(list);
  for (int i = index; i >= 0; i--)
    if (i < count && (list->op[i] == 1 || list->op[i] == 2)) return list->op[i] == 1;
  for (int i = count - 1; i > index; i--)
    if (list->op[i] == 1 || list->op[i] == 2) return list->op[i] == 1;
  return 0;
}

/* Hold of the list at a time, before the gate latency */
int mts_gate_hold(int port, long long time) {
  const struct schedule *running;
  int64_t start;
  int64_t end;
  int index = entry_at(port, time, &running, &start, &end);
  if (index < 0) return 0;
  return hold_of_entry(running, index);
}

/* Start of the hold run that contains a time, or -1 when the hold is clear there */
long long mts_gate_hold_since(int port, long long time, long long horizon) {
  const struct schedule *running;
  int64_t start;
  int64_t end;
  int64_t at = time;
  if (!mts_gate_hold(port, time)) return -1;
  while (time - at < horizon) {
    if (entry_at(port, at, &running, &start, &end) < 0) return at;
    if (start <= 0 || !mts_gate_hold(port, start - 1)) return start;
    at = start - 1;
  }
  return at;
}

/* Latest time at or before a time at which the hold went from set to clear, -1 while the hold is
   set there or within no horizon */
long long mts_gate_release_before(int port, long long time, long long horizon) {
  const struct schedule *running;
  int64_t start;
  int64_t end;
  int64_t at = time;
  if (mts_gate_hold(port, time)) return -1;
  while (time - at < horizon) {
    if (entry_at(port, at, &running, &start, &end) < 0 || start <= 0) return -1;
    if (mts_gate_hold(port, start - 1)) return start;
    at = start - 1;
  }
  return -1;
}

/* Next time at or after a time at which the hold goes from clear to set, -1 within no horizon */
long long mts_gate_next_hold(int port, long long time, long long horizon) {
  const struct schedule *running;
  int64_t start;
  int64_t end;
  int64_t at = time;
  int held = mts_gate_hold(port, time);
  while (at < time + horizon) {
    if (entry_at(port, at, &running, &start, &end) < 0 && end == NEVER) return -1;
    if (end == NEVER || end >= time + horizon) return -1;
    at = end;
    int next = mts_gate_hold(port, at);
    if (next && !held) return at;
    held = next;
  }
  return -1;
}

/* Transitions of the hold from clear to set in (from, to] */
int mts_gate_hold_count(int port, long long from, long long to) {
  int count = 0;
  long long at = from;
  for (;;) {
    long long next = mts_gate_next_hold(port, at, to - at + 1);
    if (next < 0 || next > to) return count;
    count++;
    at = next;
  }
}

/* Earliest time from a given time at which the frame fits in an open window, -1 within no horizon. */
long long mts_gate_earliest(int port, int traffic_class, long long from, long long need,
                            long long horizon) {
  int64_t time = from;
  int64_t limit = from + horizon;
  while (time < limit) {
    int64_t boundary;
    if (gate_at(port, traffic_class, time, &boundary)) {
      int64_t close = close_time(port, traffic_class, time, time + need + 1);
      if (time + need <= close) return time;
      time = close;
    } else {
      if (boundary == NEVER) return -1;
      time = boundary;
    }
  }
  return -1;
}
