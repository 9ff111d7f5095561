// One volume granted once at every map lead

#include <algorithm>
#include <cstdio>
#include <iterator>
#include <map>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "eld_harness.h"
#include "eld_ledger.h"
#include "eld_setup.h"

namespace eld {

using TestFunction = void (*)(Harness&);

namespace {

// Back-to-back hints of one stream across a tick
constexpr int kStreamHints = 48;

// How the volume of an allocation is announced: not at all (plain), by a hint admitted a frame
// ahead of the pass, by a hint decided in the last cycle before hint_frame passes its frame, or
// by a hint sent after that (late)
enum Timing { kTimingPlain = 0, kTimingAhead, kTimingLastCycle, kTimingLate, kNumTimings };
const char* timing_name(int timing) {
  static const char* names[kNumTimings] = {"plain", "hint ahead", "hint in the last cycle", "hint late"};
  return names[timing];
}

// Reports lost in a row from the first burst after the volume arrives, and how
enum Loss { kLossNone = 0, kLossCrc, kLossBurst };
const int kLossPatterns[7][2] = {{0, kLossNone}, {1, kLossCrc},   {1, kLossBurst}, {2, kLossCrc},
                                 {2, kLossBurst}, {3, kLossCrc}, {3, kLossBurst}};
const char* loss_name(int kind) { return kind == kLossCrc ? "bad CRC" : kind == kLossBurst ? "missing burst" : "none"; }

// One allocation's volume: the words reach its queue after its burst in frame - 1, in time for
// its burst in frame, which is the hint's map frame
struct Volume {
  int port = 0;
  int alloc = 0;
  int timing = kTimingPlain;
  uint32_t frame = 0;
  uint32_t words = 0;
  int lost = 0;
  int loss = kLossNone;
  bool resolved = true;
  bool hinted = false;
  bool stream_met = false;
  int first_words = 0;
};

uint32_t every_port(const Harness& h) { return (1u << h.params.ports) - 1; }

void wait_at(Harness& h, uint32_t frame, int position) {
  h.run_until([&] { return h.line_known && h.model.frame() == frame && h.line_position == position; },
              3 * kCoreCyclesPerFrame, "a line position of a frame");
}

// Frame number of a 16-bit frame near the model's frame
uint32_t full_frame(const Harness& h, uint16_t frame) {
  const uint32_t now = h.model.frame();
  return now + static_cast<int16_t>(frame - static_cast<uint16_t>(now));
}

// A stream of hints for one allocation and map frame, timed so that the tick that passes the
// frame falls in its middle. The words fall by 16 from hint to hint, so that the last hint
// admitted sets the volume and a design that took an earlier one would grant words that never
// arrive. Returns whether one hint was decided in the last cycle before hint_frame changed and the
// next in the first cycle after.
bool run_stream(Harness& h, Volume& v, int latency) {
  const uint32_t f = h.model.frame();
  const int lead_cycles = kStreamHints / 2 - latency;
  wait_at(h, f, kFrameWords - 1 - std::max(1, lead_cycles * 81 / 125));
  if (!h.hints_idle()) h.fail("hints still wait in the port ahead of the stream");
  const size_t from = h.model.hint_log.size();
  for (int i = 0; i < kStreamHints; ++i)
    h.queue_hint(v.port, v.alloc, v.frame, static_cast<uint32_t>(16 * (v.first_words + kStreamHints - 1 - i)));
  wait_hint_tick(h);
  const int64_t change = h.core_cycle - 1;
  h.wait_hints_idle(kCoreCyclesPerFrame);

  // Find the last admitted and the first late hint of the stream
  const HintStreamEdge edge = hint_stream_edge(h, from);
  const int64_t last_admitted = edge.last_admitted, first_late = edge.first_late;
  const int admitted = edge.admitted, late = edge.late;
  const bool met = admitted > 0 && late > 0 && last_admitted + 1 == first_late && first_late == change + 1;
  h.note("stream for port " + std::to_string(v.port) + " allocation " + std::to_string(v.alloc) + " map frame " +
         std::to_string(v.frame) + ": " + std::to_string(admitted) + " admitted up to cycle " +
         std::to_string(last_admitted) + ", " + std::to_string(late) + " late from cycle " +
         std::to_string(first_late) + ", hint_frame changed in cycle " + std::to_string(change + 1));
  return met;
}

// Grants of one allocation with idle words, as the test admits them: polls, lost-report grants
// and the words of those beyond a poll, and grants with idle words admitted by neither
struct IdleAccount {
  int grants = 0;
  int polls = 0;
  int lost_grants = 0;
  uint64_t lost_words = 0;
  int over = 0;
  std::string first_over;
};

// Lost-report rule of one pass for one allocation, as the test derives it from the maps and the
// losses it placed
struct PassView {
  bool lost = false;
  bool lgrant = false;
  uint32_t floor = 0;
};

// Reports of one allocation as its ONU sees them: the map frames that held a grant for it, whether
// a report was lost since the newest good one (age above 0), and the next pass to derive
struct ReportTrack {
  std::set<uint32_t> granted;
  bool unreported = false;
  bool started = false;
  uint32_t next_pass = 0;
};

// Totals of one class of allocations
struct ClassTotal {
  int allocations = 0;
  uint64_t offered = 0, granted = 0, silent = 0, lost_words = 0;
  int polls = 0, lost_grants = 0, over = 0, undrained = 0;
};

}  // namespace

// Every allocation of every port takes one volume, a multiple of 16 words, in a frame of its own
// among LEAD + 3, and is granted by its assured rate alone (fixed 0, no excess weight, a poll
// every frame, a minimum grant of 16), so that every pass grants it at least the minimum grant
// and its burst carries a report. Half of the allocations are cooperative, and the hint of their
// volume comes a frame ahead, in the last cycle before hint_frame passes its frame, or late. One,
// two or three reports after the volume are lost to a bad CRC or a missing burst. Every
// allocation must be granted exactly its volume plus its polls, the grants of its missing bursts
// and its lost-report grants: the ONU sends the whole volume as data, and fills no grant with
// idle words but a poll (the minimum grant with nothing queued) and a lost-report grant. A
// lost-report grant may hold idle words only in a map whose pass has lgrant set, and then at most
// floor words, since the fixed credit is 0. The test derives lost, lgrant and floor for every
// pass from the design's maps and the losses it placed, and holds the model's record of each pass
// to them. The words of such a grant beyond the queue, less the minimum grant where the queue is
// empty and a poll would carry it, are counted apart. The maps are compared with the model as
// everywhere.
static void run_grant_once(Harness& h, int lead) {
  h.power_on();
  h.wait_init_done();
  const int count = std::min({32, h.params.onus, h.params.allocs});
  const int span = lead + 3;
  std::vector<Volume> volumes;
  int plain_index = 0, coop_index = 0;
  for (int p = 0; p < h.params.ports; ++p) {
    PortSetup setup;
    setup.onus = count;
    setup.allocs_per_onu = 1;
    setup.offset = h.rng() % 4096;
    setup.allocations.resize(count);
    for (int a = 0; a < count; ++a) {
      const int g = p * count + a;
      AllocSetup& alloc = setup.allocations[a];
      alloc.assured = 16 * (10 + g % 7);
      alloc.poll = 1;
      alloc.coop = a % 2 == 1;
      alloc.onu = a;
      Volume v;
      v.port = p;
      v.alloc = a;
      v.words = 16 * (4 + (g * 37) % 60);
      int pattern = 0, offset = 0;
      if (!alloc.coop) {
        const int j = plain_index++;
        offset = j % span;
        pattern = j % 7;
      } else {
        const int j = coop_index++;
        v.timing = j < span ? kTimingLastCycle : j % 2 ? kTimingAhead : kTimingLate;
        offset = j % span;
        pattern = j % 7;
        if (v.timing == kTimingLastCycle) {
          v.resolved = false;
          v.words = 0;
          v.first_words = 20 + (j * 7) % 30;
        }
      }
      v.lost = kLossPatterns[pattern][0];
      v.loss = kLossPatterns[pattern][1];
      v.frame = static_cast<uint32_t>(offset);
      volumes.push_back(v);
    }
    setup_port(h, p, setup);
  }
  h.start_scheduler(every_port(h), lead);

  // Learn where the tick falls against the line's frame start
  wait_hint_tick(h);
  int64_t latency = 0;
  for (int i = 0; i < 2; ++i) {
    h.run_until([&] { return h.line_known && h.line_position == kFrameWords - 1; }, 2 * kCoreCyclesPerFrame,
                "the end of a frame");
    h.run_until([&] { return h.line_position == 0; }, kCoreCyclesPerFrame, "the frame start");
    const int64_t line_start = h.core_cycle;
    wait_hint_tick(h);
    latency = std::max(latency, h.core_cycle - line_start);
  }
  h.note("hint_frame changes " + std::to_string(latency) + " core cycles after the line's frame start");

  // Place the volumes and lost reports from a frame whose map no pass has built yet, and note
  // the map that the pass reading each lost report builds
  const uint32_t first = h.model.frame() + lead + 4;
  uint32_t last_event = first;
  std::set<std::tuple<int, int, uint32_t>> lost_report_maps, lost_bursts;
  for (Volume& v : volumes) {
    v.frame += first;
    AllocState& alloc = h.onus.allocs[v.port][v.alloc];
    if (v.resolved) alloc.fronthaul[v.frame] += v.words;
    for (int k = 0; k < v.lost; ++k) {
      FaultRequest request;
      request.kind = v.loss == kLossCrc ? kFaultBadCrc : kFaultSilent;
      h.onus.faults[{v.port, v.frame + k}][alloc.onu] = request;
      lost_bursts.insert({v.port, v.alloc, v.frame + k});
      lost_report_maps.insert({v.port, v.alloc, v.frame + k + 2 + static_cast<uint32_t>(lead)});
    }
    last_event = std::max(last_event, v.frame + std::max(v.lost, 1));
  }

  // Hints: the words that the source last got admitted for each allocation and map frame
  std::map<std::pair<uint32_t, uint16_t>, uint32_t> admitted;
  h.on_hint = [&](const HintRecord& r) {
    if (r.outcome == kHintAdmitted) admitted[{r.alloc(), r.frame()}] = r.words();
  };

  // At each hook, the late hints for the frame that the tick has just passed, then the hints
  // for the frame that hint_frame now shows
  h.on_frame_hook = [&] {
    const uint32_t frame = full_frame(h, h.hint_frame());
    for (Volume& v : volumes)
      if ((v.timing == kTimingLate && v.frame + 1 == frame) || (v.timing == kTimingAhead && v.frame == frame)) {
        if (v.hinted) continue;
        h.queue_hint(v.port, v.alloc, v.frame, v.words);
        v.hinted = true;
      }
  };

  // The volume of a stream is the last hint admitted, which reaches the queue with the map
  GrantLedger ledger(h);
  for (const Volume& v : volumes) ledger.watch(v.port, v.alloc);
  ledger.before = [&](int p, const MapFrame& map) {
    for (Volume& v : volumes) {
      if (v.resolved || v.port != p || v.frame != map.frame) continue;
      auto found = admitted.find({static_cast<uint32_t>(p * kAllocStride + v.alloc), static_cast<uint16_t>(v.frame)});
      if (found == admitted.end()) {
        h.fail("no hint of the stream for port " + std::to_string(p) + " allocation " + std::to_string(v.alloc) +
               " was admitted");
      } else {
        v.words = found->second;
        h.onus.allocs[p][v.alloc].fronthaul[v.frame] += v.words;
      }
      v.resolved = true;
    }
  };

  // Derive the lost-report rule of each pass up to pass F from the maps seen so far: a report of
  // burst F - 1 is fresh when map F - 1 held a grant and no loss was placed on that burst. The
  // floor takes the passes since the last grant from the map frames, because every pass runs.
  std::map<std::pair<int, int>, ReportTrack> tracks;
  std::map<std::tuple<int, int, uint32_t>, PassView> views;
  auto derive = [&](int p, int a, uint32_t pass) {
    ReportTrack& track = tracks[{p, a}];
    if (!track.started) {
      track.next_pass = pass;
      track.started = true;
    }
    const uint32_t assured = h.onus.allocs[p][a].sla.assured;
    for (uint32_t f = track.next_pass; static_cast<int32_t>(f - pass) <= 0; ++f) {
      const uint32_t map = f + 1 + static_cast<uint32_t>(lead);
      const bool owed = track.granted.count(f - 1) != 0;
      const bool fresh = owed && !lost_bursts.count({p, a, f - 1});
      PassView view;
      view.lost = owed && !fresh;
      track.unreported = fresh ? false : (view.lost || track.unreported);
      bool flight = false;
      for (uint32_t m = f; m != map; ++m) flight = flight || track.granted.count(m) != 0;
      view.lgrant = !fresh && track.unreported && (owed || !flight);
      auto last = track.granted.lower_bound(map);
      if (view.lgrant && last != track.granted.begin()) {
        const uint32_t frames = std::min<uint32_t>(map - *std::prev(last), kCreditFrames);
        view.floor = assured * frames;
      }
      views[{p, a, f}] = view;
    }
    track.next_pass = pass + 1;
  };

  // Sort the grants with idle words: a poll, a lost-report grant of at most floor words in a map
  // whose pass has lgrant set, or a grant beyond its queue
  std::map<std::pair<int, int>, IdleAccount> idle;
  ledger.on_grant = [&](const GrantLedger::Grant& g) {
    const uint32_t pass = g.frame - 1 - static_cast<uint32_t>(lead);
    derive(g.port, g.alloc, pass);
    if (g.len > 0) tracks[{g.port, g.alloc}].granted.insert(g.frame);
    const PassView& view = views[{g.port, g.alloc, pass}];
    IdleAccount& account = idle[{g.port, g.alloc}];
    account.grants++;
    if (g.silent || g.sent >= g.len) return;
    const int min_grant = static_cast<int>(h.model.port[g.port].effective_min_grant());
    if (g.sent == 0 && g.len == min_grant) {
      account.polls++;
    } else if (view.lgrant && static_cast<uint32_t>(g.len) <= view.floor) {
      account.lost_grants++;
      account.polls += g.sent == 0;
      account.lost_words += g.len - g.sent - (g.sent == 0 ? min_grant : 0);
    } else {
      account.over++;
      if (account.first_over.empty())
        account.first_over = "map frame " + std::to_string(g.frame) + " granted " + std::to_string(g.len) +
                             " words with " + std::to_string(g.queue) + " queued";
    }
  };
  ledger.attach();

  // Frame by frame, with a stream where the next tick builds the frame of a last-cycle hint
  auto drained = [&] {
    for (const Volume& v : volumes) {
      const AllocState& alloc = h.onus.allocs[v.port][v.alloc];
      if (!v.resolved || alloc.queue != 0 || !alloc.fronthaul.empty()) return false;
    }
    return true;
  };
  const uint32_t settle = last_event + 2 * lead + 6;
  const uint32_t limit = last_event + 40;
  int streams = 0, streams_met = 0;
  for (;;) {
    const uint32_t f = h.model.frame();
    if (f >= settle && drained()) break;
    if (f >= limit) {
      h.fail("the volumes were not drained by frame " + std::to_string(limit));
      break;
    }
    Volume* stream = nullptr;
    for (Volume& v : volumes)
      if (v.timing == kTimingLastCycle && !v.hinted && v.frame == f + 2 + lead) stream = &v;
    if (stream) {
      h.run_until([&] { return h.line_known && h.model.frame() == f && h.line_position > 4200; },
                  2 * kCoreCyclesPerFrame, "the hook of the frame");
      stream->hinted = true;
      stream->stream_met = run_stream(h, *stream, static_cast<int>(latency));
      streams++;
      streams_met += stream->stream_met;
      if (!stream->stream_met)
        h.fail("the stream for map frame " + std::to_string(stream->frame) +
               " did not meet the tick with one hint in the last cycle before and one in the first cycle after "
               "the change of hint_frame");
    }
    h.run_until([&] { return h.model.frame() == f + 1; }, 2 * kCoreCyclesPerFrame, "the next frame");
  }
  h.wait_hints_idle(2 * kCoreCyclesPerFrame);
  h.on_frame_hook = nullptr;
  h.check_hint_counters();
  h.finish_traffic();
  ledger.detach();
  h.on_hint = nullptr;

  // Pass 1 must have left no allocation short, or the premise of the counts breaks
  int short_passes = 0;
  for (const GrantRecord& g : h.model.grants)
    if (ledger.watched(g.port, g.alloc) && g.short_reason != kNotShort) short_passes++;
  if (short_passes) h.fail("pass 1 left " + std::to_string(short_passes) + " grants short, so the counts are not decided");

  // Hold the model's record of every derived pass to the derived rule, and the derived lost
  // reports to the losses placed
  std::map<std::tuple<int, int, uint32_t>, const GrantRecord*> records;
  for (const GrantRecord& g : h.model.grants)
    if (ledger.watched(g.port, g.alloc)) records[{g.port, g.alloc, g.frame}] = &g;
  int lgrant_passes = 0, carried_passes = 0, lost_passes = 0, rule_mismatches = 0;
  uint32_t widest_floor = 0;
  for (const auto& entry : views) {
    const int p = std::get<0>(entry.first), a = std::get<1>(entry.first);
    const uint32_t pass = std::get<2>(entry.first);
    const PassView& view = entry.second;
    lost_passes += view.lost;
    lgrant_passes += view.lgrant;
    carried_passes += view.lgrant && !view.lost;
    const uint32_t assured = h.onus.allocs[p][a].sla.assured;
    if (view.lgrant && assured > 0) widest_floor = std::max(widest_floor, view.floor / assured);
    const std::string where =
        "port " + std::to_string(p) + " allocation " + std::to_string(a) + " pass " + std::to_string(pass) + ": ";
    const bool placed = lost_report_maps.count({p, a, pass + 1 + static_cast<uint32_t>(lead)}) != 0;
    if (view.lost != placed && ++rule_mismatches <= 8)
      h.fail(where + (placed ? "a placed loss was not an owed report" : "a report was lost where no loss was placed"));
    auto record = records.find(entry.first);
    if (record == records.end()) {
      if (++rule_mismatches <= 8) h.fail(where + "the model holds no record of the pass");
      continue;
    }
    const GrantRecord& g = *record->second;
    const bool carried = view.lgrant && !view.lost;
    if ((g.lost != view.lost || g.floor != view.floor || g.carried != carried) && ++rule_mismatches <= 8)
      h.fail(where + "the model has lost " + std::to_string(g.lost) + " floor " + std::to_string(g.floor) +
             " carried " + std::to_string(g.carried) + ", the maps and losses give lost " +
             std::to_string(view.lost) + " lgrant " + std::to_string(view.lgrant) + " floor " +
             std::to_string(view.floor));
  }
  if (lost_passes == 0 || lost_passes != static_cast<int>(lost_report_maps.size()))
    h.fail(std::to_string(lost_passes) + " passes were derived with a lost report, for " +
           std::to_string(lost_report_maps.size()) + " losses placed");

  // Each allocation: the whole volume sent as data, no idle words but in polls and lost-report
  // grants
  std::map<std::tuple<int, int, int>, ClassTotal> classes;
  ClassTotal all;
  int failed_allocs = 0;
  for (const Volume& v : volumes) {
    const GrantLedger::Account& account = ledger.accounts[{v.port, v.alloc}];
    const IdleAccount& extra = idle[{v.port, v.alloc}];
    if (extra.grants != account.grants)
      h.fail("the test sorted " + std::to_string(extra.grants) + " of the " + std::to_string(account.grants) +
             " grants of port " + std::to_string(v.port) + " allocation " + std::to_string(v.alloc));
    const int min_grant = static_cast<int>(h.model.port[v.port].effective_min_grant());
    const int64_t queue = h.onus.allocs[v.port][v.alloc].queue;
    const bool undrained = account.data != v.words || queue != 0;
    const uint64_t expected =
        v.words + static_cast<uint64_t>(min_grant) * extra.polls + account.silent + extra.lost_words;
    for (ClassTotal* total : {&classes[{v.timing, v.lost, v.loss}], &all}) {
      total->allocations++;
      total->offered += v.words;
      total->granted += account.granted;
      total->silent += account.silent;
      total->polls += extra.polls;
      total->lost_grants += extra.lost_grants;
      total->lost_words += extra.lost_words;
      total->over += extra.over > 0;
      total->undrained += undrained;
    }
    if (extra.over == 0 && !undrained && account.granted == expected) continue;
    char text[360];
    std::snprintf(text, sizeof(text),
                  "port %d allocation %d (%s, %d lost, %s): volume %u in frame %u, granted %llu in %d grants, "
                  "%llu sent as data, %d polls, %llu in missing bursts, %d lost-report grants with %llu words "
                  "beyond a poll, %lld still queued, %d grants with idle words beyond a poll%s%s",
                  v.port, v.alloc, timing_name(v.timing), v.lost, loss_name(v.loss), v.words, v.frame,
                  static_cast<unsigned long long>(account.granted), account.grants,
                  static_cast<unsigned long long>(account.data), extra.polls,
                  static_cast<unsigned long long>(account.silent), extra.lost_grants,
                  static_cast<unsigned long long>(extra.lost_words), static_cast<long long>(queue), extra.over,
                  extra.over ? ", first: " : "", extra.first_over.c_str());
    if (++failed_allocs <= 16) h.fail(text);
  }

  // Granted beside offered, per class and in all
  for (const auto& entry : classes) {
    const ClassTotal& c = entry.second;
    std::printf("RESULT grant_once lead %d %s, %d lost (%s): allocations %d offered %llu granted %llu polls %d "
                "missing_bursts %llu lost_report_grants %d (%llu words) over_granted %d undrained %d\n",
                lead, timing_name(std::get<0>(entry.first)), std::get<1>(entry.first), loss_name(std::get<2>(entry.first)),
                c.allocations, static_cast<unsigned long long>(c.offered), static_cast<unsigned long long>(c.granted),
                c.polls, static_cast<unsigned long long>(c.silent), c.lost_grants,
                static_cast<unsigned long long>(c.lost_words), c.over, c.undrained);
  }
  std::printf("RESULT grant_once lead %d all: allocations %d offered %llu granted %llu polls %d (x16 %llu) "
              "missing_bursts %llu lost_report_grants %d (%llu words) excess %lld over_granted %d undrained %d "
              "streams %d of %d met, maps %llu, passes with lgrant %d (%d without a lost report, floor up to %u "
              "frames), rule mismatches %d\n",
              lead, all.allocations, static_cast<unsigned long long>(all.offered),
              static_cast<unsigned long long>(all.granted), all.polls, 16ull * all.polls,
              static_cast<unsigned long long>(all.silent), all.lost_grants,
              static_cast<unsigned long long>(all.lost_words),
              static_cast<long long>(all.granted) -
                  static_cast<long long>(all.offered + 16ull * all.polls + all.silent + all.lost_words),
              all.over, all.undrained, streams_met, streams, static_cast<unsigned long long>(h.maps_compared),
              lgrant_passes, carried_passes, widest_floor, rule_mismatches);

  // Every case of the sweep was reached
  bool timings[kNumTimings] = {};
  bool losses[2][3][4] = {};
  for (const Volume& v : volumes) {
    timings[v.timing] = true;
    losses[v.timing != kTimingPlain][v.loss][v.lost] = true;
  }
  for (int t = 0; t < kNumTimings; ++t)
    if (!timings[t]) h.fail(std::string("no allocation took a volume with ") + timing_name(t));
  for (int coop = 0; coop < 2; ++coop)
    for (int lost = 1; lost <= 3; ++lost)
      for (int loss : {kLossCrc, kLossBurst})
        if (!losses[coop][loss][lost])
          h.fail(std::string(coop ? "no cooperative" : "no plain") + " allocation lost " + std::to_string(lost) +
                 " reports to a " + loss_name(loss));
  if (streams == 0 || streams_met != streams) h.fail("not every stream met its tick");
}

static void test_grant_once(Harness& h) { run_grant_once(h, 0); }
static void test_grant_once_lead1(Harness& h) { run_grant_once(h, 1); }
static void test_grant_once_lead2(Harness& h) { run_grant_once(h, 2); }

void register_grant_tests(std::map<std::string, TestFunction>& tests) {
  tests["grant_once"] = test_grant_once;
  tests["grant_once_lead1"] = test_grant_once_lead1;
  tests["grant_once_lead2"] = test_grant_once_lead2;
}

}  // namespace eld
