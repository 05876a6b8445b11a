// CPU agent
#include "cpu_agent.h"

#include <map>

#include "env.h"

namespace tb {

CpuAgent::CpuAgent(Env& env) : env_(env) {}

void CpuAgent::drive(Pins&) {
  if (!config.write_pct || config.lines.empty() || !config.lane_mask) return;
  if (!env_.rng.chance(config.write_pct)) return;
  const uint64_t line = config.lines[env_.rng.below(config.lines.size())];
  const uint64_t mask = config.lane_mask & env_.rng.next();
  if (!mask) return;
  uint8_t data[kLineBytes];
  for (uint8_t& byte : data) byte = env_.rng.byte();
  env_.home[home_link(line)]->cpu_write(line, mask, data);
  ++writes;
}

void CpuAgent::write(uint64_t byte_addr, const std::vector<uint8_t>& bytes) {
  std::map<uint64_t, std::pair<uint64_t, std::vector<uint8_t>>> lines;
  for (size_t index = 0; index < bytes.size(); ++index) {
    const uint64_t addr = byte_addr + index;
    auto& line = lines[addr >> 6];
    line.second.resize(kLineBytes);
    line.first |= uint64_t{1} << (addr & 63);
    line.second[addr & 63] = bytes[index];
  }
  for (const auto& entry : lines)
    env_.home[home_link(entry.first)]->cpu_write(entry.first, entry.second.first, entry.second.second.data());
  ++writes;
}

uint8_t CpuAgent::read(uint64_t byte_addr) const { return env_.home[home_link(byte_addr >> 6)]->read_byte(byte_addr); }

}  // namespace tb
