// ----------------------------------------------------------------------------
// lgh_tso_checker.cpp
// Axiomatic TSO checker for recorded executions
// ----------------------------------------------------------------------------

#include "lgh_tso_checker.h"

#include <algorithm>
#include <deque>
#include <queue>
#include <sstream>
#include <stdexcept>

namespace lgh {

namespace {

constexpr int kInitial = -1;

uint64_t SizeMask(unsigned size) { return size == 8 ? ~0ull : (1ull << (8 * size)) - 1; }

bool Reads(const MemoryOp& op) {
  return op.kind == OpKind::Load || op.kind == OpKind::Amo || op.kind == OpKind::Lr;
}

bool Writes(const MemoryOp& op) {
  return op.kind == OpKind::Store || op.kind == OpKind::Amo ||
         (op.kind == OpKind::Sc && op.sc_success);
}

bool HasLocation(const MemoryOp& op) { return Reads(op) || Writes(op); }

// ----------------------------------------------------------------------------
// Event graph
// ----------------------------------------------------------------------------

struct Event {
  unsigned        hart;
  size_t          index;
  const MemoryOp* op;
  int             source    = kInitial;  // rf source of a read
  int             co_index  = -1;        // position of a write in co
};

struct Edge {
  int         to;
  const char* relation;
};

using Graph = std::vector<std::vector<Edge>>;

struct Cycle {
  std::vector<int>         nodes;
  std::vector<std::string> relations;
};

// Tarjan, iterative, so that long random runs cannot overflow the stack
std::vector<std::vector<int>> CyclicComponents(const Graph& graph) {
  const int                     count = static_cast<int>(graph.size());
  std::vector<int>              order(count, -1), low(count, 0), stack;
  std::vector<bool>             on_stack(count, false);
  std::vector<std::vector<int>> components;
  int                           counter = 0;

  for (int root = 0; root < count; root++) {
    if (order[root] >= 0) continue;

    std::vector<std::pair<int, size_t>> frames{{root, 0}};
    order[root] = low[root] = counter++;
    stack.push_back(root);
    on_stack[root] = true;

    while (!frames.empty()) {
      auto& [node, next] = frames.back();
      if (next < graph[node].size()) {
        const int to = graph[node][next++].to;
        if (order[to] < 0) {
          order[to] = low[to] = counter++;
          stack.push_back(to);
          on_stack[to] = true;
          frames.push_back({to, 0});
        } else if (on_stack[to]) {
          low[node] = std::min(low[node], order[to]);
        }
        continue;
      }

      const int done = node;
      frames.pop_back();
      if (!frames.empty()) low[frames.back().first] = std::min(low[frames.back().first], low[done]);
      if (low[done] != order[done]) continue;

      std::vector<int> component;
      int              member;
      do {
        member = stack.back();
        stack.pop_back();
        on_stack[member] = false;
        component.push_back(member);
      } while (member != done);

      bool self_loop = false;
      for (const auto& edge : graph[done]) self_loop |= edge.to == done;
      if (component.size() > 1 || self_loop) components.push_back(component);
    }
  }
  return components;
}

// Shortest cycle through a sample of the component's nodes, found by BFS
Cycle ShortCycle(const Graph& graph, const std::vector<int>& component) {
  constexpr size_t kStarts = 64;

  std::vector<bool> member(graph.size(), false);
  for (int node : component) member[node] = true;

  Cycle best;
  for (size_t start_index = 0; start_index < std::min(component.size(), kStarts); start_index++) {
    const int                    start = component[start_index];
    std::vector<int>             parent(graph.size(), -2);
    std::vector<const char*>     via(graph.size(), nullptr);
    std::queue<int>              frontier;
    int                          last = -1;
    const char*                  closing = nullptr;

    frontier.push(start);
    parent[start] = -1;
    while (!frontier.empty() && last < 0) {
      const int node = frontier.front();
      frontier.pop();
      for (const auto& edge : graph[node]) {
        if (!member[edge.to]) continue;
        if (edge.to == start) {
          last    = node;
          closing = edge.relation;
          break;
        }
        if (parent[edge.to] != -2) continue;
        parent[edge.to] = node;
        via[edge.to]    = edge.relation;
        frontier.push(edge.to);
      }
    }
    if (last < 0) continue;

    Cycle cycle;
    for (int node = last; node != -1; node = parent[node]) cycle.nodes.push_back(node);
    std::reverse(cycle.nodes.begin(), cycle.nodes.end());
    for (size_t i = 1; i < cycle.nodes.size(); i++) cycle.relations.push_back(via[cycle.nodes[i]]);
    cycle.relations.push_back(closing);

    if (best.nodes.empty() || cycle.nodes.size() < best.nodes.size()) best = cycle;
  }
  return best;
}

std::string Describe(const Event& event) {
  const MemoryOp&    op = *event.op;
  std::ostringstream text;
  text << "H" << event.hart << "#" << event.index << " ";
  switch (op.kind) {
    case OpKind::Load:  text << "ld"; break;
    case OpKind::Store: text << "st"; break;
    case OpKind::Fence: text << "fence"; break;
    case OpKind::Amo:   text << "amo"; break;
    case OpKind::Lr:    text << "lr"; break;
    case OpKind::Sc:    text << (op.sc_success ? "sc" : "sc.fail"); break;
  }
  text << std::hex;
  if (HasLocation(op)) text << " [0x" << op.address << "]";
  if (Reads(op)) text << " read 0x" << (op.read_value & SizeMask(op.size));
  if (Writes(op)) text << " wrote 0x" << (op.write_value & SizeMask(op.size));
  text << std::dec << " (seq " << op.sequence << ")";
  return text.str();
}

// ----------------------------------------------------------------------------
// Checker
// ----------------------------------------------------------------------------

class Checker {
 public:
  explicit Checker(const Execution& execution) : execution_(execution) {}

  CheckResult Run() {
    if (!Flatten() || !BuildCoherence() || !BuildReadsFrom()) return result_;
    if (FindCycle(UniprocGraph(), Verdict::Uniproc, "uniprocessor")) return result_;
    if (!CheckReservations()) return result_;
    FindCycle(GlobalGraph(), Verdict::Tso, "TSO");
    return result_;
  }

 private:
  bool Fail(Verdict verdict, const std::string& report) {
    result_.verdict = verdict;
    result_.report  = std::string(ToString(verdict)) + ": " + report;
    return false;
  }

  // Events, locations and sequence numbers
  bool Flatten() {
    for (unsigned hart = 0; hart < execution_.harts.size(); hart++) {
      const auto& ops = execution_.harts[hart];
      for (size_t index = 0; index < ops.size(); index++) {
        const MemoryOp& whole = ops[index];
        if (index > 0 && whole.sequence <= ops[index - 1].sequence)
          return Fail(Verdict::BadInput, "sequence not increasing at " +
                                             Describe(Event{hart, index, &whole}));

        std::vector<MemoryOp> split;
        try {
          split = SplitOp(whole);
        } catch (const std::invalid_argument& error) {
          return Fail(Verdict::BadInput, error.what());
        }
        for (const MemoryOp& part : split) {
          parts_.push_back(part);
          events_.push_back({hart, index, &parts_.back()});
          const Event&    event = events_.back();
          const MemoryOp& op    = *event.op;
          if (!HasLocation(op)) continue;

          const unsigned size = op.size;
          if (size < 1 || op.address % kWordBytes + size > kWordBytes)
            return Fail(Verdict::BadInput, "access crosses a word at " + Describe(event));
          if (IsAtomic(op.kind) && op.address % size != 0)
            return Fail(Verdict::BadInput, "misaligned atomic at " + Describe(event));
          const auto [location, inserted] = sizes_.emplace(op.address, size);
          if (!inserted && location->second != size)
            return Fail(Verdict::BadInput, "location accessed with two sizes at " + Describe(event));
        }
      }
    }

    uint64_t end = 0;
    bool     first = true;
    for (const auto& [address, size] : sizes_) {
      if (!first && address < end) {
        std::ostringstream text;
        text << "locations overlap at 0x" << std::hex << address;
        return Fail(Verdict::BadInput, text.str());
      }
      first = false;
      end   = address + size;
    }
    return true;
  }

  // Writes by value, then co positions from the harness's order
  bool BuildCoherence() {
    for (int id = 0; id < static_cast<int>(events_.size()); id++) {
      const MemoryOp& op = *events_[id].op;
      if (!Writes(op)) continue;

      const uint64_t value = op.write_value & SizeMask(op.size);
      if (value == 0)
        return Fail(Verdict::BadInput, "store of the initial value 0 at " + Describe(events_[id]));
      if (!writers_[op.address].emplace(value, id).second)
        return Fail(Verdict::BadInput, "value written twice at " + Describe(events_[id]));
    }

    for (const auto& [address, values] : execution_.coherence) {
      if (values.empty()) continue;
      const auto writers = writers_.find(address);
      if (writers == writers_.end()) {
        std::ostringstream text;
        text << "coherence order for unwritten address 0x" << std::hex << address;
        return Fail(Verdict::BadInput, text.str());
      }

      auto& chain = coherence_[address];
      for (uint64_t value : values) {
        const auto writer = writers->second.find(value & SizeMask(sizes_[address]));
        if (writer == writers->second.end() || events_[writer->second].co_index >= 0) {
          std::ostringstream text;
          text << "coherence order at 0x" << std::hex << address << " holds 0x" << value
               << ", which is not one unordered store";
          return Fail(Verdict::BadInput, text.str());
        }
        events_[writer->second].co_index = static_cast<int>(chain.size());
        chain.push_back(writer->second);
      }
    }

    for (const auto& event : events_)
      if (Writes(*event.op) && event.co_index < 0)
        return Fail(Verdict::BadInput, "store missing from coherence order: " + Describe(event));
    return true;
  }

  bool BuildReadsFrom() {
    for (auto& event : events_) {
      const MemoryOp& op = *event.op;
      if (!Reads(op)) continue;

      const uint64_t value = op.read_value & SizeMask(op.size);
      if (value == 0) continue;

      const auto writers = writers_.find(op.address);
      if (writers == writers_.end() || writers->second.count(value) == 0)
        return Fail(Verdict::UnknownValue, "no store wrote the value read by " + Describe(event));
      event.source = writers->second.at(value);
    }
    return true;
  }

  // ----------------------------------------------------------------------------
  // Relations
  // ----------------------------------------------------------------------------

  void AddCommunication(Graph* graph, bool external_rf_only) const {
    for (const auto& [address, chain] : coherence_)
      for (size_t i = 1; i < chain.size(); i++) (*graph)[chain[i - 1]].push_back({chain[i], "co"});

    for (int id = 0; id < static_cast<int>(events_.size()); id++) {
      const Event& event = events_[id];
      if (!Reads(*event.op)) continue;

      if (event.source != kInitial &&
          (!external_rf_only || events_[event.source].hart != event.hart))
        (*graph)[event.source].push_back({id, external_rf_only ? "rfe" : "rf"});

      // fr to the next write in co is enough, because co is chained
      const auto chain = coherence_.find(event.op->address);
      if (chain == coherence_.end()) continue;
      const size_t next = event.source == kInitial ? 0 : events_[event.source].co_index + 1;
      if (next < chain->second.size() && chain->second[next] != id)
        (*graph)[id].push_back({chain->second[next], "fr"});
    }
  }

  Graph UniprocGraph() const {
    Graph graph(events_.size());
    std::map<std::pair<unsigned, uint64_t>, int> previous;
    for (int id = 0; id < static_cast<int>(events_.size()); id++) {
      const Event& event = events_[id];
      if (!HasLocation(*event.op)) continue;

      const auto key   = std::make_pair(event.hart, event.op->address);
      const auto found = previous.find(key);
      if (found != previous.end()) graph[found->second].push_back({id, "po-loc"});
      previous[key] = id;
    }
    AddCommunication(&graph, false);
    return graph;
  }

  // Preserved program order needs at most two edges per event: to the next
  // store or ordering operation, and, unless the event is a plain store, to
  // the next load or ordering operation.
  Graph GlobalGraph() const {
    Graph graph(events_.size());
    int   hart_end = static_cast<int>(events_.size());
    int   next_store = -1, next_load = -1;
    for (int id = hart_end - 1; id >= 0; id--) {
      if (id + 1 == hart_end || events_[id + 1].hart != events_[id].hart) {
        next_store = -1;
        next_load  = -1;
      }

      const OpKind kind = events_[id].op->kind;
      if (next_store >= 0) graph[id].push_back({next_store, "ppo"});
      if (next_load >= 0 && kind != OpKind::Store) graph[id].push_back({next_load, "ppo"});
      if (kind != OpKind::Load) next_store = id;
      if (kind != OpKind::Store) next_load = id;
    }
    AddCommunication(&graph, true);
    return graph;
  }

  bool FindCycle(const Graph& graph, Verdict verdict, const char* axiom) {
    const auto components = CyclicComponents(graph);
    if (components.empty()) return false;

    const Cycle        cycle = ShortCycle(graph, components.front());
    std::ostringstream text;
    text << axiom << " cycle of " << cycle.nodes.size() << " events:";
    for (size_t i = 0; i < cycle.nodes.size(); i++) {
      const Event& event = events_[cycle.nodes[i]];
      text << "\n    " << Describe(event) << "\n      -" << cycle.relations[i] << "->";
      result_.cycle.push_back({event.hart, event.index});
    }
    text << " (first event)";
    result_.relations = cycle.relations;
    Fail(verdict, text.str());
    return true;
  }

  // No other hart's store may come between an LR's source and its SC in co
  bool CheckReservations() {
    int reservation = -1;
    for (int id = 0; id < static_cast<int>(events_.size()); id++) {
      const Event& event = events_[id];
      if (event.index == 0) reservation = -1;
      if (event.op->kind == OpKind::Lr) reservation = id;
      if (event.op->kind != OpKind::Sc) continue;

      const int lr = reservation;
      reservation  = -1;
      if (lr < 0 || !event.op->sc_success || events_[lr].op->address != event.op->address)
        continue;

      const int  source = events_[lr].source;
      const int  from   = source == kInitial ? 0 : events_[source].co_index + 1;
      const auto& chain = coherence_.at(event.op->address);
      for (int position = from; position < event.co_index; position++) {
        const Event& other = events_[chain[position]];
        if (other.hart != event.hart)
          return Fail(Verdict::Atomicity, Describe(other) + " lies between " +
                                              Describe(events_[lr]) + " and " + Describe(event));
      }
    }
    return true;
  }

  const Execution&                            execution_;
  std::deque<MemoryOp>                        parts_;
  std::vector<Event>                          events_;
  std::map<uint64_t, unsigned>                sizes_;
  std::map<uint64_t, std::map<uint64_t, int>> writers_;
  std::map<uint64_t, std::vector<int>>        coherence_;
  CheckResult                                 result_;
};

}  // namespace

std::vector<MemoryOp> SplitOp(const MemoryOp& op) {
  if (op.kind != OpKind::Load && op.kind != OpKind::Store) return {op};
  std::vector<MemoryOp> parts;
  for (const auto& part : SplitAccess(op.address, op.size, op.second_address)) {
    MemoryOp half       = op;
    half.address        = part.address;
    half.size           = part.size;
    half.read_value     = (op.read_value >> (8 * part.shift)) & SizeMask(part.size);
    half.write_value    = (op.write_value >> (8 * part.shift)) & SizeMask(part.size);
    half.second_address = 0;
    parts.push_back(half);
  }
  return parts;
}

const char* ToString(Verdict verdict) {
  switch (verdict) {
    case Verdict::Pass:         return "pass";
    case Verdict::BadInput:     return "bad input";
    case Verdict::UnknownValue: return "unknown value";
    case Verdict::Uniproc:      return "uniprocessor violation";
    case Verdict::Atomicity:    return "atomicity violation";
    case Verdict::Tso:          return "TSO violation";
  }
  return "?";
}

CheckResult CheckExecution(const Execution& execution) { return Checker(execution).Run(); }

// ----------------------------------------------------------------------------
// Coherence from ownership epochs
// ----------------------------------------------------------------------------

bool DeriveCoherence(const Execution& execution, const std::vector<LineHistory>& lines,
                     CoherenceOrder* coherence, std::string* error) {
  auto fail = [error](const std::string& text) {
    *error = text;
    return false;
  };
  auto hex = [](uint64_t value) {
    std::ostringstream text;
    text << "0x" << std::hex << value;
    return text.str();
  };

  // Each hart's writes per address, in program order
  struct Pending {
    std::vector<uint64_t> values;
    size_t                performed = 0;
  };
  std::map<std::pair<unsigned, uint64_t>, Pending>   pending;
  std::map<uint64_t, std::map<uint64_t, unsigned>>   locations;  // line -> address -> size
  for (unsigned hart = 0; hart < execution.harts.size(); hart++) {
    for (const auto& whole : execution.harts[hart]) {
      if (!Writes(whole)) continue;
      for (const auto& op : SplitOp(whole)) {
        pending[{hart, op.address}].values.push_back(op.write_value & SizeMask(op.size));
        locations[op.address / kLineBytes * kLineBytes][op.address] = op.size;
      }
    }
  }

  coherence->clear();
  for (const auto& line : lines) {
    if (line.line_address % kLineBytes != 0)
      return fail("line address " + hex(line.line_address) + " is not aligned");
    const auto written = locations.find(line.line_address);
    if (written == locations.end()) continue;

    std::map<uint64_t, uint64_t> current;
    for (size_t epoch_index = 0; epoch_index < line.epochs.size(); epoch_index++) {
      const OwnershipEpoch& epoch = line.epochs[epoch_index];
      for (const auto& [address, size] : written->second) {
        uint64_t end_value = 0;
        for (unsigned i = 0; i < size; i++)
          end_value |= static_cast<uint64_t>(epoch.data[address % kLineBytes + i]) << (8 * i);
        if (end_value == current[address]) continue;

        // The value left at the epoch end marks the owner's last performed store
        auto&       owner = pending[{epoch.hart, address}];
        const auto  begin = owner.values.begin() + owner.performed;
        const auto  last  = std::find(begin, owner.values.end(), end_value);
        if (last == owner.values.end())
          return fail("epoch " + std::to_string(epoch_index) + " of line " +
                      hex(line.line_address) + " ends with " + hex(end_value) + " at " +
                      hex(address) + ", which is no unperformed store of hart " +
                      std::to_string(epoch.hart));

        auto& chain = (*coherence)[address];
        chain.insert(chain.end(), begin, last + 1);
        owner.performed   = static_cast<size_t>(last - owner.values.begin()) + 1;
        current[address] = end_value;
      }
    }
  }

  for (const auto& [key, owner] : pending)
    if (owner.performed != owner.values.size())
      return fail("hart " + std::to_string(key.first) + " store of " +
                  hex(owner.values[owner.performed]) + " to " + hex(key.second) +
                  " is in no ownership epoch");
  return true;
}

}  // namespace lgh
