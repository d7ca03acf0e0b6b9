// Testbench utilities

#include "tb_util.h"

#include <cctype>
#include <cstring>
#include <fstream>
#include <sstream>

// Load a text memory image
bool SparseMemory::load_image(const std::string &path, std::string &error) {
  std::ifstream file(path);
  if (!file) {
    error = "cannot open image " + path;
    return false;
  }

  uint64_t addr = 0;
  std::string line;
  int line_number = 0;
  while (std::getline(file, line)) {
    line_number++;
    while (!line.empty() && std::isspace(static_cast<unsigned char>(line.back()))) line.pop_back();
    if (line.empty() || line[0] == '#') continue;

    // Set the current address
    if (line[0] == '@') {
      addr = std::stoull(line.substr(1), nullptr, 16);
      continue;
    }

    // Write hex bytes from the current address
    if (line.size() % 2 != 0) {
      error = path + ":" + std::to_string(line_number) + ": odd number of hex digits";
      return false;
    }
    for (size_t i = 0; i < line.size(); i += 2) {
      char pair[3] = {line[i], line[i + 1], 0};
      char *end = nullptr;
      unsigned long value = std::strtoul(pair, &end, 16);
      if (end != pair + 2) {
        error = path + ":" + std::to_string(line_number) + ": bad hex byte";
        return false;
      }
      write(addr++, static_cast<uint8_t>(value));
    }
  }
  return true;
}

const JsonValue &JsonValue::at(const std::string &key) const {
  static const JsonValue null_value;
  auto member = members.find(key);
  return member == members.end() ? null_value : member->second;
}

int64_t JsonValue::as_int(int64_t fallback) const {
  if (kind != kNumber) return fallback;
  return is_integer ? integer : static_cast<int64_t>(number);
}

std::string JsonValue::as_string(const std::string &fallback) const {
  return kind == kString ? text : fallback;
}

namespace {

class JsonParser {
 public:
  explicit JsonParser(const std::string &text) : text_(text) {}

  bool parse(JsonValue &value, std::string &error) {
    if (!parse_value(value)) {
      error = "JSON syntax error at offset " + std::to_string(pos_);
      return false;
    }
    skip_space();
    if (pos_ != text_.size()) {
      error = "trailing data after JSON value";
      return false;
    }
    return true;
  }

 private:
  void skip_space() {
    while (pos_ < text_.size() && std::isspace(static_cast<unsigned char>(text_[pos_]))) pos_++;
  }

  bool expect(char c) {
    skip_space();
    if (pos_ < text_.size() && text_[pos_] == c) {
      pos_++;
      return true;
    }
    return false;
  }

  bool parse_string(std::string &out) {
    if (!expect('"')) return false;
    while (pos_ < text_.size() && text_[pos_] != '"') {
      char c = text_[pos_++];
      if (c == '\\' && pos_ < text_.size()) {
        char escaped = text_[pos_++];
        switch (escaped) {
          case 'n': out += '\n'; break;
          case 't': out += '\t'; break;
          case 'u': pos_ += 4; out += '?'; break;
          default: out += escaped; break;
        }
      } else {
        out += c;
      }
    }
    return expect('"');
  }

  bool parse_value(JsonValue &value) {
    skip_space();
    if (pos_ >= text_.size()) return false;
    char c = text_[pos_];

    // Objects
    if (c == '{') {
      pos_++;
      value.kind = JsonValue::kObject;
      if (expect('}')) return true;
      do {
        std::string key;
        if (!parse_string(key) || !expect(':')) return false;
        if (!parse_value(value.members[key])) return false;
      } while (expect(','));
      return expect('}');
    }

    // Arrays
    if (c == '[') {
      pos_++;
      value.kind = JsonValue::kArray;
      if (expect(']')) return true;
      do {
        value.items.emplace_back();
        if (!parse_value(value.items.back())) return false;
      } while (expect(','));
      return expect(']');
    }

    // Strings and literals
    if (c == '"') {
      value.kind = JsonValue::kString;
      return parse_string(value.text);
    }
    if (text_.compare(pos_, 4, "true") == 0) {
      pos_ += 4;
      value.kind = JsonValue::kBool;
      value.boolean = true;
      return true;
    }
    if (text_.compare(pos_, 5, "false") == 0) {
      pos_ += 5;
      value.kind = JsonValue::kBool;
      return true;
    }
    if (text_.compare(pos_, 4, "null") == 0) {
      pos_ += 4;
      return true;
    }

    // Numbers, kept exact when integral
    size_t start = pos_;
    while (pos_ < text_.size() && (std::isdigit(static_cast<unsigned char>(text_[pos_])) ||
                                   std::strchr("+-.eE", text_[pos_]) != nullptr)) {
      pos_++;
    }
    if (pos_ == start) return false;
    std::string number = text_.substr(start, pos_ - start);
    value.kind = JsonValue::kNumber;
    value.number = std::strtod(number.c_str(), nullptr);
    if (number.find_first_of(".eE") == std::string::npos) {
      value.is_integer = true;
      value.integer = std::strtoll(number.c_str(), nullptr, 10);
    }
    return true;
  }

  const std::string &text_;
  size_t pos_ = 0;
};

}  // namespace

bool parse_json_file(const std::string &path, JsonValue &root, std::string &error) {
  std::ifstream file(path);
  if (!file) {
    error = "cannot open " + path;
    return false;
  }
  std::stringstream buffer;
  buffer << file.rdbuf();
  std::string text = buffer.str();
  JsonParser parser(text);
  return parser.parse(root, error);
}
