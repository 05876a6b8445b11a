// Top-level test entry: +test=NAME picks the test, +seed=N its random stream
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "env.h"

namespace {

const char* plusarg(int argc, char** argv, const char* prefix) {
  const size_t length = std::strlen(prefix);
  for (int index = 1; index < argc; ++index)
    if (std::strncmp(argv[index], prefix, length) == 0) return argv[index] + length;
  return nullptr;
}

}  // namespace

int main(int argc, char** argv) {
  const char* name = plusarg(argc, argv, "+test=");
  const char* seed_text = plusarg(argc, argv, "+seed=");
  const char* cycles_text = plusarg(argc, argv, "+cycles=");
  const tb::TestEntry* entry = nullptr;
  for (const tb::TestEntry& candidate : tb::test_registry())
    if (name && std::strcmp(candidate.name, name) == 0) entry = &candidate;
  if (!entry) {
    std::printf("unknown test '%s'; the tests are:\n", name ? name : "");
    for (const tb::TestEntry& candidate : tb::test_registry()) std::printf("  %s\n", candidate.name);
    return 2;
  }
  const uint64_t seed = seed_text ? std::strtoull(seed_text, nullptr, 10) : 1;
  const tb::Cycle limit = cycles_text ? std::strtoull(cycles_text, nullptr, 10) : entry->cycle_limit;
  std::printf("test %s, seed %llu, watchdog %llu cycles, build with %d ports, %d slices, %d links, %d contexts\n",
              entry->name, static_cast<unsigned long long>(seed), static_cast<unsigned long long>(limit), tb::kPorts,
              tb::kSlices, tb::kLinks, tb::kContexts);

  tb::Env env(argc, argv, seed, limit);
  try {
    entry->body(env);
  } catch (const tb::StopRun&) {
  }
  return env.finish(entry->name);
}
