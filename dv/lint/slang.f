// Lint waivers for slang
// Add each waiver as a -Wno-<name> option, with a comment above it giving the reason.
