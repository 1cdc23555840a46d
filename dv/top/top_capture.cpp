#include "top_capture.h"

#include <cstdio>
#include <cstring>

namespace nt {

namespace {

std::vector<std::string> split_fields(const char *line) {
  std::vector<std::string> fields;
  std::string current;
  for (const char *c = line; *c && *c != '\n'; c++) {
    if (*c == '\t') {
      fields.push_back(current);
      current.clear();
    } else {
      current += *c;
    }
  }
  fields.push_back(current);
  return fields;
}

}  // namespace

bool tshark_fields(Bench &bench, const std::string &path, const std::string &filter,
                   const std::vector<std::string> &preferences, const std::vector<std::string> &fields,
                   const TsharkRow &row) {
  std::string command = "tshark -n -r '" + path + "'";
  if (!filter.empty()) command += " -Y '" + filter + "'";
  for (const std::string &preference : preferences) command += " -o " + preference;
  command += " -T fields -E separator=/t";
  for (const std::string &field : fields) command += " -e " + field;
  // stderr joins the rows, so a missing tshark or a warning shows as an unparsed line
  command += " 2>&1";

  FILE *pipe = popen(command.c_str(), "r");
  if (!pipe) {
    bench.error("cannot run tshark");
    return false;
  }
  char line[1024];
  while (fgets(line, sizeof(line), pipe)) {
    if (strstr(line, "Running as user")) continue;
    std::vector<std::string> values = split_fields(line);
    if (values.size() != fields.size()) {
      bench.error("tshark on " + path + ": unparsed line " + line);
      continue;
    }
    if (!row(values)) break;
  }
  int status = pclose(pipe);
  if (status != 0) bench.error("tshark exited with status " + std::to_string(status) + " on " + path);
  return true;
}

}  // namespace nt
